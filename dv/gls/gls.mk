GLS_CASES ?= smoke record_mix flow_ring_wrap_short
GLS_STAGE ?= synth
IVERILOG ?= iverilog
VVP ?= vvp
PYTHON ?= python3
YOSYS ?= yosys

GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_MACRO_MODELS := $(addprefix dv/gls/,fakeram7_2048x39.v fakeram7_128x64.v fakeram7_256x32.v)
GLS_LIBERTY = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib) \
  $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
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

# units that take the stage's netlist (every unit by default), the others run from RTL
GLS_NETLIST_UNITS ?=
gls_netlist_units = $(or $(GLS_NETLIST_UNITS),$(GLS_UNITS_$(1)))
gls_rtl_units = $(filter-out $(call gls_netlist_units,$(1)),$(GLS_UNITS_$(1)))

# a run with a chosen set of netlists writes to a folder of its own (build/gls/final_ctl_loop)
gls_space := $(subst x, ,x)
GLS_ROOT = build/gls/$(GLS_STAGE)$(if $(GLS_NETLIST_UNITS),_$(subst $(gls_space),_,$(strip $(GLS_NETLIST_UNITS))))

gls_top_netlist = $(or $(GLS_NETLIST_$(1)),build/syn/$(1)/results/asap7/hrl_$(call gls_lower,$(1))/base/1_2_yosys.v)
gls_unit_netlist = $(GLS_PNR_ROOT)/$(1)_$(2)/results/asap7/hrl_$(call gls_lower,$(1))_$(2)/base/$(gls_unit_file)
gls_netlists = $(if $(filter synth,$(GLS_STAGE)),$(call gls_top_netlist,$(1)),\
  $(foreach unit,$(call gls_netlist_units,$(1)),$(call gls_unit_netlist,$(1),$(unit))))

# Each unit is read from a copy, whose module is renamed to hrl_<unit>_netlist if the unit is
# adapted. A unit run from RTL is read as Yosys elaborates it, because Icarus cannot compile the
# RTL itself.
gls_unit_copy = $(GLS_ROOT)/$(1)/hrl_$(2)_$(if $(filter $(2),$(call gls_netlist_units,$(1))),netlist,rtl).v
gls_unit_sources = $(if $(filter $(2),$(GLS_ADAPTED)),dv/gls/hrl_$(2)_adapter.sv) $(call gls_unit_copy,$(1),$(2))
gls_sources = $(if $(filter synth,$(GLS_STAGE)),$(call gls_top_netlist,$(1)),\
  rtl/hrl_pkg.sv rtl/hrl_top.sv \
  $(foreach unit,$(GLS_UNITS_$(1)),$(call gls_unit_sources,$(1),$(unit))))

# The RTL is elaborated with SYNTHESIS defined, so that its RAMs and clock gates are the macros
# and ICG cells of the netlists, and is not optimized or mapped.
gls_elaborate = TMPDIR=/tmp $(YOSYS) -q -l $(GLS_ROOT)/$(1)/hrl_$(2)_elab.log -p " \
  read_liberty -lib $(GLS_LIBERTY); \
  read_slang -D SYNTHESIS $(if $(filter S,$(1)),-D HRL_BUILD_S) -f rtl/hrl_$(call gls_lower,$(1)).f \
    --top hrl_$(2); \
  hierarchy -top hrl_$(2); proc; flatten; bwmuxmap; bmuxmap; demuxmap; opt_clean; \
  write_verilog -noattr $(GLS_ROOT)/$(1)/hrl_$(2)_elab.v"

.PHONY: gls gls-F gls-S

gls: gls-F gls-S

# Icarus reports the edge paths under ifnone in the cell models and ignores them, so its
# messages go to compile.log and only its exit status counts
gls-F gls-S: gls-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for tool in $(IVERILOG) $(VVP) $(PYTHON) $(YOSYS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@if [ "$(GLS_STAGE)" = synth ] && [ -n "$(GLS_NETLIST_UNITS)" ]; then \
	  echo "gls $*: GLS_NETLIST_UNITS applies to the unit stages, not to GLS_STAGE=synth"; exit 1; \
	fi; \
	for unit in $(GLS_NETLIST_UNITS); do \
	  case " $(GLS_UNITS_$*) " in *" $$unit "*) ;; \
	    *) echo "gls $*: $$unit is not a unit of build $* ($(GLS_UNITS_$*))"; exit 1;; \
	  esac; \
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
	  run=$$(echo $$netlist | sed -n 's|.*/\($*_[a-z]*\)/results/.*|\1|p'); \
	  target=$${run:+$(gls_unit_target)-$$run}; \
	  target=$${target:-synth-$*}; \
	  if [ ! -s $$netlist ]; then \
	    echo "gls $*: no netlist $$netlist, run make -C syn $$target"; status=1; continue; \
	  fi; \
	  sums=$(GLS_PNR_ROOT)/$$run/inputs.sha256; \
	  if [ -n "$$run" ] && [ -s $$sums ]; then \
	    echo "gls $*: $$netlist of revision $$(cat $(GLS_PNR_ROOT)/$$run/revision.txt)"; \
	    sha256sum --quiet -c $$sums > /dev/null 2>&1 || \
	      { echo "gls $*: the inputs of $$run have changed since its run, run make -C syn $$target"; status=1; }; \
	    continue; \
	  fi; \
	  stale=$$(find $(call gls_rtl,$*) -newer $$netlist | head -n 1); \
	  if [ -n "$$stale" ]; then \
	    echo "gls $*: $$netlist is older than $$stale, run make -C syn $$target"; status=1; \
	  fi; \
	done; \
	exit $$status
	rm -rf $(GLS_ROOT)/$*
	mkdir -p $(GLS_ROOT)/$*
	@$(if $(filter synth,$(GLS_STAGE)),true,for unit in $(call gls_rtl_units,$*); do \
	  echo "gls $*: $$unit from RTL"; \
	  $(call gls_elaborate,$*,$${unit}) || { echo "gls $*: elaboration of hrl_$$unit failed"; exit 1; }; \
	done)
	@for unit in $(if $(filter synth,$(GLS_STAGE)),,$(GLS_UNITS_$*)); do \
	  case " $(call gls_netlist_units,$*) " in \
	    *" $$unit "*) source=$(GLS_PNR_ROOT)/$*_$$unit/results/asap7/hrl_$(call gls_lower,$*)_$$unit/base/$(gls_unit_file); \
	      copy=$(GLS_ROOT)/$*/hrl_$${unit}_netlist.v;; \
	    *) source=$(GLS_ROOT)/$*/hrl_$${unit}_elab.v; copy=$(GLS_ROOT)/$*/hrl_$${unit}_rtl.v;; \
	  esac; \
	  case " $(GLS_ADAPTED) " in *" $$unit "*) name=hrl_$${unit}_netlist;; *) name=hrl_$$unit;; esac; \
	  sed -E "s/^module hrl_$$unit([ (])/module $$name\1/" $$source > $$copy; \
	  [ "$$(grep -cE '^module ' $$copy)" = 1 ] && grep -qE "^module $$name[ (]" $$copy || \
	    { echo "gls $*: $$source does not hold module hrl_$$unit alone"; exit 1; }; \
	done
	@cells=$$(grep -ohE '^ *(fakeram7_[0-9x]+|[A-Za-z0-9]+_ASAP7_75t_[RLS]) ' $(call gls_sources,$*) | sort -u); \
	  for cell in $$cells; do \
	    model=$$(grep -lE "^module $$cell *[(;]" $(GLS_MACRO_MODELS) $(GLS_CELL_MODELS)) || \
	      { echo "gls $*: no model of $$cell in the files that the gate-level test reads"; exit 1; }; \
	    case $$cell:$$model in \
	      fakeram7_*|ICG*|*empty.v) echo "gls $* model of $$cell: $$model";; \
	    esac; \
	  done
	$(PYTHON) dv/model/hrl_mkcases.py --build $* --out $(GLS_ROOT)/$*/cases $(GLS_CASES)
	$(IVERILOG) -g2012 $(if $(filter S,$*),-DHRL_BUILD_S) -s hrl_gls_tb -o $(GLS_ROOT)/$*/gls.vvp \
	  dv/gls/hrl_gls_tb.sv $(GLS_MACRO_MODELS) $(call gls_sources,$*) \
	  $(GLS_CELL_MODELS) > $(GLS_ROOT)/$*/compile.log 2>&1 || \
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
