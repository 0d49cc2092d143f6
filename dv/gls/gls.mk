GLS_ROOT := build/gls
GLS_CASES ?= smoke record_mix flow_ring_wrap_short
GLS_STAGE ?= synth
IVERILOG ?= iverilog
VVP ?= vvp
PYTHON ?= python3

GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MACRO_MODELS := $(addprefix dv/gls/,fakeram7_2048x39.v fakeram7_128x64.v fakeram7_256x32.v)
gls_lower = $(shell echo $(1) | tr FS fs)
gls_rtl = $(filter %.sv,$(file < rtl/hrl_$(call gls_lower,$(1)).f))

# the full-size netlist of make synth
ifneq ($(GLS_STAGE),synth)
$(error GLS_STAGE must be synth)
endif

# A netlist made in another work folder can be named for one build (GLS_NETLIST_S=path), and is
# then read where it is, without a synthesis step.
GLS_NETLIST_F ?=
GLS_NETLIST_S ?=
gls_top_netlist = $(or $(GLS_NETLIST_$(1)),build/syn/$(1)/results/asap7/hrl_$(call gls_lower,$(1))/base/1_2_yosys.v)
gls_netlists = $(call gls_top_netlist,$(1))
gls_sources = $(call gls_top_netlist,$(1))

.PHONY: gls gls-F gls-S

gls: gls-F gls-S

# Icarus reports the edge paths under ifnone in the cell models and ignores them, so its
# messages go to compile.log and only its exit status counts
gls-F gls-S: gls-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for tool in $(IVERILOG) $(VVP) $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@netlist=$(call gls_top_netlist,$*); \
	if [ -z "$(GLS_NETLIST_$*)" ]; then \
	  if [ ! -s $$netlist ] || [ -n "$$(find $(call gls_rtl,$*) -newer $$netlist)" ]; then \
	    echo "gls $*: $$netlist is missing or older than the RTL, running make -C syn synth-$*"; \
	    $(MAKE) -C syn synth-$*; \
	  fi; \
	fi
	@status=0; \
	for netlist in $(call gls_netlists,$*); do \
	  if [ ! -s $$netlist ]; then \
	    echo "gls $*: no netlist $$netlist, run make -C syn synth-$*"; status=1; continue; \
	  fi; \
	  stale=$$(find $(call gls_rtl,$*) -newer $$netlist | head -n 1); \
	  if [ -n "$$stale" ]; then \
	    echo "gls $*: $$netlist is older than $$stale, run make -C syn synth-$*"; status=1; \
	  fi; \
	done; \
	exit $$status
	@cells=$$(grep -ohE '^ *(fakeram7_[0-9x]+|ICG[A-Za-z0-9_]+) ' $(call gls_netlists,$*) | sort -u); \
	  for cell in $$cells; do \
	    model=$$(grep -lE "^module $$cell[ (]" $(GLS_MACRO_MODELS) $(GLS_CELL_DIR)/*RVT*.v) || \
	      { echo "no model of $$cell in the files that the gate-level test reads"; exit 1; }; \
	    echo "gls $* model of $$cell: $$model"; \
	  done
	rm -rf $(GLS_ROOT)/$*
	mkdir -p $(GLS_ROOT)/$*
	$(PYTHON) dv/model/hrl_mkcases.py --build $* --out $(GLS_ROOT)/$*/cases $(GLS_CASES)
	$(IVERILOG) -g2012 $(if $(filter S,$*),-DHRL_BUILD_S) -s hrl_gls_tb -o $(GLS_ROOT)/$*/gls.vvp \
	  dv/gls/hrl_gls_tb.sv $(GLS_MACRO_MODELS) $(call gls_sources,$*) \
	  $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v > $(GLS_ROOT)/$*/compile.log 2>&1 || \
	  { tail -n 20 $(GLS_ROOT)/$*/compile.log; exit 1; }
	@failed=0; for case in $(GLS_CASES); do \
	  log=$(GLS_ROOT)/$*/$$case.log; \
	  start=$$(date +%s); \
	  $(VVP) -n $(GLS_ROOT)/$*/gls.vvp +case=$(GLS_ROOT)/$*/cases/$$case > $$log 2>&1 || true; \
	  echo "gls $* $(GLS_STAGE) $$case, $$(( $$(date +%s) - start )) s:"; tail -n 3 $$log; \
	  grep -q '^PASS gls' $$log && ! grep -q '^FAIL' $$log || failed=1; \
	done; exit $$failed
