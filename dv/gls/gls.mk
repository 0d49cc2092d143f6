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

# A netlist made in another work folder can be named for one build (GLS_NETLIST_S=path), and is
# then read where it is, without a synthesis step.
GLS_NETLIST_F ?=
GLS_NETLIST_S ?=
gls_input = $(or $(GLS_NETLIST_$(1)),$(call gls_netlist,$(1)))

.PHONY: gls gls-F gls-S

gls: gls-F gls-S

# Icarus reports the edge paths under ifnone in the cell models and ignores them, so its
# messages go to compile.log and only its exit status counts
gls-F gls-S: gls-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for tool in $(IVERILOG) $(VVP) $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	if [ "$(GLS_STAGE)" = synth ] && [ -z "$(GLS_NETLIST_$*)" ]; then $(MAKE) -C syn pnr-synth-$*; fi
	@test -s $(call gls_input,$*) || { echo "no netlist $(call gls_input,$*), run make pnr"; exit 1; }
	@stale=$$(find $(call gls_rtl,$*) -newer $(call gls_input,$*) | head -n 1); \
	  test -z "$$stale" || { echo "$(call gls_input,$*) is older than $$stale, run make pnr"; exit 1; }
	@cells=$$(grep -ohE '^ *(fakeram7_[0-9x]+|ICG[A-Za-z0-9_]+) ' $(call gls_input,$*) | sort -u); \
	  for cell in $$cells; do \
	    model=$$(grep -lE "^module $$cell[ (]" $(GLS_MACRO_MODELS) $(GLS_CELL_DIR)/*RVT*.v) || \
	      { echo "no model of $$cell in the files that the gate-level test reads"; exit 1; }; \
	    echo "gls $* model of $$cell: $$model"; \
	  done
	rm -rf $(GLS_ROOT)/$*
	mkdir -p $(GLS_ROOT)/$*
	$(PYTHON) dv/model/hrl_mkcases.py --build $* --out $(GLS_ROOT)/$*/cases $(GLS_CASES)
	$(IVERILOG) -g2012 $(if $(filter S,$*),-DHRL_BUILD_S) -s hrl_gls_tb -o $(GLS_ROOT)/$*/gls.vvp \
	  dv/gls/hrl_gls_tb.sv $(GLS_MACRO_MODELS) $(call gls_input,$*) \
	  $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v > $(GLS_ROOT)/$*/compile.log 2>&1 || \
	  { tail -n 20 $(GLS_ROOT)/$*/compile.log; exit 1; }
	@failed=0; for case in $(GLS_CASES); do \
	  log=$(GLS_ROOT)/$*/$$case.log; \
	  $(VVP) -n $(GLS_ROOT)/$*/gls.vvp +case=$(GLS_ROOT)/$*/cases/$$case > $$log 2>&1 || true; \
	  echo "gls $* $$case:"; tail -n 3 $$log; \
	  grep -q '^PASS gls' $$log && ! grep -q '^FAIL' $$log || failed=1; \
	done; exit $$failed
