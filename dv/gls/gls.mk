GLS_ROOT := build/gls
GLS_CASES ?= smoke record_mix
GLS_STAGE ?= synth
IVERILOG ?= iverilog
VVP ?= vvp
PYTHON ?= python3

GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MACRO_MODELS := $(addprefix dv/gls/,fakeram7_2048x39.v fakeram7_128x64.v fakeram7_256x32.v \
  fakeram7_64x25.v)
gls_lower = $(shell echo $(1) | tr FS fs)
gls_results = build/pnr/$(1)/results/asap7/hrl_$(call gls_lower,$(1))/base
gls_rtl = $(filter %.sv,$(file < rtl/hrl_$(call gls_lower,$(1)).f))

# the synthesis netlist of the layout run, or its routed netlist after make pnr
ifeq ($(GLS_STAGE),synth)
gls_netlist = $(call gls_results,$(1))/1_2_yosys.v
else ifeq ($(GLS_STAGE),final)
gls_netlist = $(call gls_results,$(1))/6_final.v
else
$(error GLS_STAGE must be synth or final)
endif

.PHONY: gls gls-F gls-S

gls: gls-F gls-S

# Icarus reports the edge paths under ifnone in the cell models and ignores them, so its
# messages go to compile.log and only its exit status counts
gls-F gls-S: gls-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for tool in $(IVERILOG) $(VVP) $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	if [ "$(GLS_STAGE)" = synth ]; then $(MAKE) -C syn pnr-synth-$*; fi
	@test -s $(call gls_netlist,$*) || { echo "no netlist $(call gls_netlist,$*), run make pnr"; exit 1; }
	@stale=$$(find $(call gls_rtl,$*) -newer $(call gls_netlist,$*) | head -n 1); \
	  test -z "$$stale" || { echo "$(call gls_netlist,$*) is older than $$stale, run make pnr"; exit 1; }
	rm -rf $(GLS_ROOT)/$*
	mkdir -p $(GLS_ROOT)/$*
	$(PYTHON) dv/model/hrl_mkcases.py --build $* --out $(GLS_ROOT)/$*/cases $(GLS_CASES)
	$(IVERILOG) -g2012 $(if $(filter S,$*),-DHRL_BUILD_S) -s hrl_gls_tb -o $(GLS_ROOT)/$*/gls.vvp \
	  dv/gls/hrl_gls_tb.sv $(GLS_MACRO_MODELS) $(call gls_netlist,$*) \
	  $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v > $(GLS_ROOT)/$*/compile.log 2>&1 || \
	  { tail -n 20 $(GLS_ROOT)/$*/compile.log; exit 1; }
	@failed=0; for case in $(GLS_CASES); do \
	  log=$(GLS_ROOT)/$*/$$case.log; \
	  $(VVP) -n $(GLS_ROOT)/$*/gls.vvp +case=$(GLS_ROOT)/$*/cases/$$case > $$log 2>&1 || true; \
	  echo "gls $* $$case:"; tail -n 3 $$log; \
	  grep -q '^PASS gls' $$log && ! grep -q '^FAIL' $$log || failed=1; \
	done; exit $$failed
