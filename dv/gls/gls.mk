GLS_ROOT = build/gls/$(GLS_STAGE)
GLS_CASES ?= smoke record_mix flow_ring_wrap_short
GLS_STAGE ?= synth
IVERILOG ?= iverilog
VVP ?= vvp
PYTHON ?= python3

GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MACRO_MODELS := $(addprefix dv/gls/,fakeram7_2048x39.v fakeram7_128x64.v fakeram7_256x32.v)
gls_lower = $(shell echo $(1) | tr FS fs)
gls_rtl = $(filter %.sv,$(file < rtl/hrl_$(call gls_lower,$(1)).f))

# every unit of hrl_top, and those that Icarus takes only through an adapter of dv/gls
GLS_UNITS_F := loop ingest emit hitbuf ctl
GLS_UNITS_S := loop ingest emit ctl
GLS_ADAPTED := loop ingest emit ctl

# the full-size netlist of make synth, or a unit netlist of each layout run
ifeq ($(GLS_STAGE),synth)
else ifeq ($(GLS_STAGE),unit_synth)
gls_unit_file := 1_2_yosys.v
gls_unit_target := pnr-synth
else ifeq ($(GLS_STAGE),final)
gls_unit_file := 6_final.v
gls_unit_target := pnr
else
$(error GLS_STAGE must be synth, unit_synth or final)
endif

# A netlist made in another work folder is read where it is, without a synthesis step: the whole
# block for one build with GLS_NETLIST_F=path, the units from GLS_PNR_ROOT=<folder>/build/pnr.
GLS_NETLIST_F ?=
GLS_NETLIST_S ?=
GLS_PNR_ROOT ?= build/pnr
gls_top_netlist = $(or $(GLS_NETLIST_$(1)),build/syn/$(1)/results/asap7/hrl_$(call gls_lower,$(1))/base/1_2_yosys.v)
gls_unit_netlist = $(GLS_PNR_ROOT)/$(1)_$(2)/results/asap7/hrl_$(call gls_lower,$(1))_$(2)/base/$(gls_unit_file)
gls_netlists = $(if $(filter synth,$(GLS_STAGE)),$(call gls_top_netlist,$(1)),\
  $(foreach unit,$(GLS_UNITS_$(1)),$(call gls_unit_netlist,$(1),$(unit))))

# an adapted unit's netlist is read from a copy whose module is renamed to hrl_<unit>_netlist
gls_unit_sources = $(if $(filter $(2),$(GLS_ADAPTED)),\
  dv/gls/hrl_$(2)_adapter.sv $(GLS_ROOT)/$(1)/hrl_$(2)_netlist.v,$(call gls_unit_netlist,$(1),$(2)))
gls_sources = $(if $(filter synth,$(GLS_STAGE)),$(call gls_top_netlist,$(1)),\
  rtl/hrl_pkg.sv rtl/hrl_top.sv \
  $(foreach unit,$(GLS_UNITS_$(1)),$(call gls_unit_sources,$(1),$(unit))))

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
	if [ "$(GLS_STAGE)" = synth ] && [ -z "$(GLS_NETLIST_$*)" ]; then \
	  if [ ! -s $$netlist ] || [ -n "$$(find $(call gls_rtl,$*) -newer $$netlist)" ]; then \
	    echo "gls $*: $$netlist is missing or older than the RTL, running make -C syn synth-$*"; \
	    $(MAKE) -C syn synth-$*; \
	  fi; \
	fi
	@status=0; \
	for netlist in $(call gls_netlists,$*); do \
	  unit=$$(echo $$netlist | sed -n 's|.*/$*_\([a-z]*\)/results/.*|\1|p'); \
	  target=$${unit:+$(gls_unit_target)-$*_$$unit}; \
	  target=$${target:-synth-$*}; \
	  if [ ! -s $$netlist ]; then \
	    echo "gls $*: no netlist $$netlist, run make -C syn $$target"; status=1; continue; \
	  fi; \
	  stale=$$(find $(call gls_rtl,$*) -newer $$netlist | head -n 1); \
	  if [ -n "$$stale" ]; then \
	    echo "gls $*: $$netlist is older than $$stale, run make -C syn $$target"; status=1; \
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
	@for unit in $(if $(filter synth,$(GLS_STAGE)),,$(filter $(GLS_ADAPTED),$(GLS_UNITS_$*))); do \
	  netlist=$(GLS_PNR_ROOT)/$*_$$unit/results/asap7/hrl_$(call gls_lower,$*)_$$unit/base/$(gls_unit_file); \
	  copy=$(GLS_ROOT)/$*/hrl_$${unit}_netlist.v; \
	  sed -E "s/^module hrl_$$unit([ (])/module hrl_$${unit}_netlist\1/" $$netlist > $$copy; \
	  [ "$$(grep -cE '^module ' $$copy)" = 1 ] && grep -qE "^module hrl_$${unit}_netlist[ (]" $$copy || \
	    { echo "gls $*: $$netlist does not hold module hrl_$$unit alone"; exit 1; }; \
	done
	$(PYTHON) dv/model/hrl_mkcases.py --build $* --out $(GLS_ROOT)/$*/cases $(GLS_CASES)
	$(IVERILOG) -g2012 $(if $(filter S,$*),-DHRL_BUILD_S) -s hrl_gls_tb -o $(GLS_ROOT)/$*/gls.vvp \
	  dv/gls/hrl_gls_tb.sv $(GLS_MACRO_MODELS) $(call gls_sources,$*) \
	  $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v > $(GLS_ROOT)/$*/compile.log 2>&1 || \
	  { tail -n 20 $(GLS_ROOT)/$*/compile.log; exit 1; }
	@if grep -E 'warning: Port .* expects' $(GLS_ROOT)/$*/compile.log; then \
	  echo "gls $*: a port of a netlist is connected with the wrong width"; exit 1; \
	fi
	@failed=0; for case in $(GLS_CASES); do \
	  log=$(GLS_ROOT)/$*/$$case.log; \
	  start=$$(date +%s); \
	  $(VVP) -n $(GLS_ROOT)/$*/gls.vvp +case=$(GLS_ROOT)/$*/cases/$$case > $$log 2>&1 || true; \
	  echo "gls $* $(GLS_STAGE) $$case, $$(( $$(date +%s) - start )) s:"; tail -n 3 $$log; \
	  grep -q '^PASS gls' $$log && ! grep -q '^FAIL' $$log || failed=1; \
	done; exit $$failed
