SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

HRL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
SYN_DIR := $(HRL_ROOT)/syn
SYN_ROOT := $(HRL_ROOT)/build/syn
PNR_ROOT := $(HRL_ROOT)/build/pnr
CELLS_ROOT := $(HRL_ROOT)/build/cells

BUILDS := F S
UNITS_F := loop ingest emit hitbuf ctl
UNITS_S := loop ingest emit ctl
PNR_RUNS := $(addprefix F_,$(UNITS_F)) $(addprefix S_,$(UNITS_S))
# detailed routing of the loop with 8 threads needs more than the machine's 23 GB
NUM_CORES ?= 4
STA ?= sta
OPENROAD ?= openroad

lower = $(shell echo $(1) | tr FS fs)

# A layout or unit synthesis run, named build_unit (F_loop), takes one unit of hrl_top at full
# size as its own top, from the build's config and SDC.
run_build = $(firstword $(subst _, ,$(1)))
run_unit = $(word 2,$(subst _, ,$(1)))
run_top = hrl_$(or $(call run_unit,$(1)),top)

# a synthesis run is a build (F) or a unit of it (F_ingest)
# yosys abc can hang with a long TMPDIR
flow = env TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config_$(call lower,$(call run_build,$(1))).mk \
	WORK_HOME=$(SYN_ROOT)/$(1) NUM_CORES=$(NUM_CORES) \
	$(if $(call run_unit,$(1)),HRL_UNIT=$(call run_unit,$(1)))

results = $(SYN_ROOT)/$(1)/results/asap7/hrl_$(call lower,$(1))/base

pnr_flow = env TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config_$(call lower,$(call run_build,$(1))).mk \
	WORK_HOME=$(PNR_ROOT)/$(1) NUM_CORES=$(NUM_CORES) HRL_UNIT=$(call run_unit,$(1))

# last flow step of a layout run, floorplan to stop before placement
PNR_STEP ?= finish

# Every module is kept, so the count is somewhat above that of the flat layout netlist. The run
# stops at the netlist because the SDC finds the reset synchronizer only in a flat design.
cells_flow = env TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config_$(call lower,$(1)).mk \
	WORK_HOME=$(CELLS_ROOT)/$(1) NUM_CORES=$(NUM_CORES) \
	SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0

SYNTH_RUNS := $(BUILDS) $(PNR_RUNS)

.PHONY: synth $(addprefix synth-,$(SYNTH_RUNS)) $(addprefix sta-,$(SYNTH_RUNS)) clean \
	pnr pnr-report $(addprefix pnr-,$(PNR_RUNS)) macros \
	$(addprefix pnr-stages-,$(PNR_RUNS)) gate-audit $(addprefix gate-audit-,$(BUILDS)) \
	pnr-cells $(addprefix pnr-cells-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

# A unit run (synth-F_ingest) synthesizes one unit as its own top, as its layout run does, and
# times its ports against the budget table.
$(addprefix synth-,$(SYNTH_RUNS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYN_ROOT)/$*
	cd $(SYN_ROOT)/$* && $(call flow,$*) clean_synth > /dev/null
	cd $(SYN_ROOT)/$* && start=$$(date +%s) && \
	  $(call flow,$*) synth > $(SYN_ROOT)/$*/flow.log 2>&1 && \
	  echo $$(( $$(date +%s) - start )) > $(SYN_ROOT)/$*/synth_seconds.txt
	$(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile sta-$*

# slow corner timing of the synthesized netlist
$(addprefix sta-,$(SYNTH_RUNS)): sta-%:
	cd $(SYN_ROOT)/$* && \
	  HRL_BUILD=$* HRL_TOP=$(call run_top,$*) \
	  HRL_LIBS="$$($(call flow,$*) -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	  HRL_NETLIST=$(call results,$*)/1_2_yosys.v \
	  HRL_SDC=$(SYN_DIR)/constraint_$(call lower,$(call run_build,$*)).sdc \
	  HRL_SECONDS=$$(cat $(SYN_ROOT)/$*/synth_seconds.txt) \
	  HRL_OUT=$(SYN_ROOT)/$* \
	  $(STA) -no_init -no_splash -exit $(SYN_DIR)/hrl_sta.tcl > $(SYN_ROOT)/$*/sta.log 2>&1
	cat $(SYN_ROOT)/$*/summary.txt

# Detailed routing of one unit takes up to 21 GB, so the units are laid out one at a time. The
# gate-level test and the timing of the assembled block then read every unit from its routed
# netlist in the same folder. A failure does not stop the steps after it, so every result is shown.
pnr:
	status=0; \
	for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile pnr-$$run || status=1; \
	done; \
	$(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile pnr-report || status=1; \
	$(MAKE) --no-print-directory -k -C $(HRL_ROOT) gls GLS_STAGE=final GLS_NETLIST_UNITS= \
	  GLS_PNR_ROOT=$(PNR_ROOT) || status=1; \
	$(MAKE) --no-print-directory -k -f $(SYN_DIR)/Makefile sta-top-F sta-top-S STA_STAGE=final \
	  STA_PNR_ROOT=$(PNR_ROOT) STA_CORNERS="WC BC" || status=1; \
	exit $$status

# The checksums of the RTL files of the run's unit, the SDC, the budget table and the unit's macro
# placement, and the config's settings as the unit resolves them, are kept with the run, and the
# report fails a run whose inputs have changed since, so a setting of one unit leaves the runs of
# the others standing.
unit_files = cd $(HRL_ROOT) && TMPDIR=/tmp $(YOSYS) -q -p " \
	  read_liberty -lib $(macro_libs); \
	  read_slang --keep-hierarchy -D SYNTHESIS $(if $(filter S_%,$(1)),-D HRL_BUILD_S) \
	    -f rtl/hrl_$(call lower,$(call run_build,$(1))).f --top hrl_$(call run_unit,$(1)); \
	  hierarchy -top hrl_$(call run_unit,$(1)); \
	  tee -q -o $(2) ls" && \
	modules=$$(sed -n 's/^  *\(hrl_[a-z_]*\).*/\1/p' $(2) | sort -u); \
	sources=$$(for module in $$modules; do ls rtl/$$module.sv; done); \
	packages=$$(grep -ohE '\bhrl_([a-z]+_)?pkg\b' $$sources | sort -u); \
	echo $$sources; for package in $$packages; do echo rtl/$$package.sv; done

# every variable that the config sets, less those of make and the file list, which the
# checksums cover
unit_settings = env -u MAKEFLAGS -u MFLAGS $(MAKE) -s --no-print-directory \
	  -f $(SYN_DIR)/config_$(call lower,$(call run_build,$(1))).mk HRL_UNIT=$(call run_unit,$(1)) \
	  --eval 'hrl_settings: ; @: $$(foreach v,$$(sort $$(.VARIABLES)),$$(if $$(filter file,$$(origin $$v)),$$(info $$v = $$($$v))))' \
	  hrl_settings | grep -vE '^(\.[A-Z_]+|CURDIR|MAKEFILE_LIST|MAKEFLAGS|SHELL|VERILOG_FILES) ' \
	  | sed 's|$(HRL_ROOT)|$$HRL_ROOT|g'

$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_ROOT)/$*
	mkdir -p $(PNR_ROOT)/$*
	files=$$($(call unit_files,$*,$(PNR_ROOT)/$*/modules.txt) | sort -u) && \
	  cd $(HRL_ROOT) && sha256sum $$files syn/constraint_$(call lower,$(call run_build,$*)).sdc \
	    syn/hrl_budget.tcl $(patsubst $(HRL_ROOT)/%,%,$(wildcard $(SYN_DIR)/hrl_$(call run_unit,$*)_macros.tcl)) \
	    > $(PNR_ROOT)/$*/inputs.sha256 && \
	  git rev-parse HEAD > $(PNR_ROOT)/$*/revision.txt
	$(call unit_settings,$*) > $(PNR_ROOT)/$*/settings.txt
	cd $(PNR_ROOT)/$* && start=$$(date +%s) && \
	  { $(call pnr_flow,$*) $(PNR_STEP) > $(PNR_ROOT)/$*/flow.log 2>&1 || \
	    { tail -n 40 $(PNR_ROOT)/$*/flow.log; echo "layout run $* failed"; exit 1; }; } && \
	  echo $$(( $$(date +%s) - start )) > $(PNR_ROOT)/$*/pnr_seconds.txt

# Continue a run that stopped at PNR_STEP or was killed, from its last finished step. The run
# keeps the checksums that it started with, so the report still fails it if the inputs changed.
.PHONY: $(addprefix pnr-resume-,$(PNR_RUNS))

$(addprefix pnr-resume-,$(PNR_RUNS)): pnr-resume-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -s $(PNR_ROOT)/$*/inputs.sha256 || { echo "no run $* to resume"; exit 1; }
	cd $(PNR_ROOT)/$* && start=$$(date +%s) && \
	  before=$$(cat $(PNR_ROOT)/$*/pnr_seconds.txt 2> /dev/null || echo 0) && \
	  rm -f $(PNR_ROOT)/$*/pnr_seconds.txt && \
	  { $(call pnr_flow,$*) $(PNR_STEP) >> $(PNR_ROOT)/$*/flow.log 2>&1 || \
	    { tail -n 40 $(PNR_ROOT)/$*/flow.log; echo "layout run $* failed"; exit 1; }; } && \
	  echo $$(( before + $$(date +%s) - start )) > $(PNR_ROOT)/$*/pnr_seconds.txt

# Synthesis alone of a layout run, into the run's own folder, for the gate-level test of the
# units. The run stops at the netlist, before the flow reads the SDC into its database.
.PHONY: $(addprefix pnr-synth-,$(PNR_RUNS))

$(addprefix pnr-synth-,$(PNR_RUNS)): pnr-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(PNR_ROOT)/$*
	cd $(PNR_ROOT)/$* && $(call pnr_flow,$*) clean_synth > /dev/null
	cd $(PNR_ROOT)/$* && \
	  { $(call pnr_flow,$*) $(PNR_ROOT)/$*/results/asap7/hrl_$(call lower,$*)/base/1_2_yosys.v \
	      > $(PNR_ROOT)/$*/synth.log 2>&1 || \
	    { tail -n 40 $(PNR_ROOT)/$*/synth.log; echo "synthesis of layout run $* failed"; exit 1; }; }

# one table row per build and corner, every build reported before a failure is returned
corner_libs = $$($(call pnr_flow,$(1)) -s print-$(2)_LIB_FILES | sed 's/^$(2)_LIB_FILES: //')

# each build reads its own macro libraries
pnr_report_build = rm -f $(PNR_ROOT)/$(1)/pnr_summary.txt; \
	HRL_PNR_ROOT=$(PNR_ROOT) HRL_ROOT=$(HRL_ROOT) HRL_BUILD=$(1) \
	  HRL_LIBS_WC="$(call corner_libs,$(1),WC)" HRL_LIBS_BC="$(call corner_libs,$(1),BC)" \
	  $(OPENROAD) -no_init -no_splash -exit $(SYN_DIR)/hrl_pnr_report.tcl \
	  > $(PNR_ROOT)/report_$(1).log 2>&1 || status=1;

pnr-report:
	status=0; \
	$(foreach run,$(PNR_RUNS),$(call pnr_report_build,$(run))) \
	HRL_HEADER=1 $(OPENROAD) -no_init -no_splash -exit $(SYN_DIR)/hrl_pnr_report.tcl \
	  > $(PNR_ROOT)/summary.txt; \
	$(foreach run,$(PNR_RUNS),test ! -d $(PNR_ROOT)/$(run) || \
	  $(call unit_settings,$(run)) > $(PNR_ROOT)/$(run)/settings_now.txt || status=1;) \
	for build in $(PNR_RUNS); do \
	  if ! test -d $(PNR_ROOT)/$$build; then \
	    echo "FAIL build $$build: not laid out, see make -C syn pnr-$$build" >> $(PNR_ROOT)/summary.txt; \
	    status=1; continue; \
	  fi; \
	  { (cd $(HRL_ROOT) && sha256sum --quiet -c $(PNR_ROOT)/$$build/inputs.sha256) && \
	    diff $(PNR_ROOT)/$$build/settings.txt $(PNR_ROOT)/$$build/settings_now.txt; } \
	    >> $(PNR_ROOT)/summary.txt 2>&1 || \
	    { echo "FAIL build $$build: its inputs have changed since the run of $$(cat $(PNR_ROOT)/$$build/revision.txt 2> /dev/null)" \
	      >> $(PNR_ROOT)/summary.txt; status=1; }; \
	  if test -s $(PNR_ROOT)/$$build/pnr_summary.txt; then \
	    cat $(PNR_ROOT)/$$build/pnr_summary.txt >> $(PNR_ROOT)/summary.txt; \
	  else \
	    echo "FAIL build $$build: no report, see $(PNR_ROOT)/report_$$build.log" >> $(PNR_ROOT)/summary.txt; \
	    status=1; \
	  fi; \
	done; \
	for build in $(PNR_RUNS); do \
	  test ! -d $(PNR_ROOT)/$$build || \
	    $(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile pnr-stages-$$build >> $(PNR_ROOT)/summary.txt || status=1; \
	done; \
	cat $(PNR_ROOT)/summary.txt; \
	exit $$status

# run time and peak memory of every flow step, from the last line of its log
$(addprefix pnr-stages-,$(PNR_RUNS)): pnr-stages-%:
	@logs=$(PNR_ROOT)/$*/logs/asap7/hrl_$(call lower,$*)/base; \
	ls $$logs/*.log > /dev/null 2>&1 || { echo "FAIL build $*: no flow logs in $$logs"; exit 1; }; \
	printf '%-6s %-28s %12s %10s\n' build step elapsed peak_mb; \
	for log in $$logs/*.log; do \
	  case $$log in *.tmp.log) echo "FAIL build $*: $$(basename $$log .tmp.log) is still running"; exit 1;; esac; \
	  line=$$(grep -h 'Elapsed time:.*Peak memory' $$log | tail -n 1 || true); \
	  [ -n "$$line" ] || { echo "FAIL build $*: no run time in $$log"; exit 1; }; \
	  elapsed=$$(echo "$$line" | sed 's/^Elapsed time: \([0-9:.]*\).*/\1/'); \
	  peak=$$(echo "$$line" | sed 's/.*Peak memory: \([0-9]*\)KB.*/\1/'); \
	  printf '%-6s %-28s %12s %10d\n' $* $$(basename $$log .log) $$elapsed $$((peak / 1024)); \
	done

# Timing of the assembled block. hrl_top is elaborated with its units as black boxes, and each unit
# is read from its layout run: the routed netlist and parasitics (final), the synthesized netlist
# with ideal clocks (unit_synth), or the routed netlist where there is one and the synthesized one
# elsewhere (mix). Only final is a sign-off result. The layout runs are read from STA_PNR_ROOT and
# the synthesized netlists from STA_SYNTH_ROOT, which can be the build/pnr folder of another clone.
STA_ROOT := $(HRL_ROOT)/build/sta
STA_STAGE ?= final
STA_PNR_ROOT ?= $(PNR_ROOT)
STA_SYNTH_ROOT ?= $(STA_PNR_ROOT)
STA_CORNERS ?= WC BC

.PHONY: $(addprefix sta-top-,$(BUILDS))

# OpenSTA reads no parameters on an instance, so they are taken out of the netlist of hrl_top
$(addprefix sta-top-,$(BUILDS)): sta-top-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@case "$(STA_STAGE)" in final|unit_synth|mix) ;; \
	  *) echo "STA_STAGE must be final, unit_synth or mix"; exit 1;; esac
	rm -rf $(STA_ROOT)/$*_$(STA_STAGE)
	mkdir -p $(STA_ROOT)/$*_$(STA_STAGE)
	cd $(HRL_ROOT) && TMPDIR=/tmp $(YOSYS) -q -l $(STA_ROOT)/$*_$(STA_STAGE)/hrl_top.log -p " \
	  read_liberty -lib $(macro_libs); \
	  read_slang -D SYNTHESIS -f rtl/hrl_$(call lower,$*).f --top hrl_top \
	    $(addprefix --blackboxed-module hrl_,$(UNITS_$*)); \
	  hierarchy -top hrl_top; \
	  opt_clean -purge; \
	  write_json $(STA_ROOT)/$*_$(STA_STAGE)/hrl_top.json; \
	  write_verilog -noattr $(STA_ROOT)/$*_$(STA_STAGE)/hrl_top_parameters.v"
	awk '/^  hrl_[a-z]+ #\($$/ {sub(/ #\($$/, ""); print; skip = 1; next} \
	  skip && /^  \) / {sub(/^  \) /, "  "); skip = 0} !skip' \
	  $(STA_ROOT)/$*_$(STA_STAGE)/hrl_top_parameters.v > $(STA_ROOT)/$*_$(STA_STAGE)/hrl_top.v
	for unit in $(UNITS_$*); do \
	  $(call unit_settings,$*_$$unit) > $(STA_ROOT)/$*_$(STA_STAGE)/settings_$$unit.txt; \
	  ($(call unit_files,$*_$$unit,$(STA_ROOT)/$*_$(STA_STAGE)/modules_$$unit.txt)) \
	    > $(STA_ROOT)/$*_$(STA_STAGE)/files_$$unit.txt; \
	done
	@status=0; \
	for corner in $(STA_CORNERS); do \
	  HRL_ROOT=$(HRL_ROOT) HRL_BUILD=$* HRL_CORNER=$$corner HRL_STAGE=$(STA_STAGE) \
	    HRL_LIBS="$$($(call flow,$*) -s print-$${corner}_LIB_FILES | sed "s/^$${corner}_LIB_FILES: //")" \
	    HRL_TOP_NETLIST=$(STA_ROOT)/$*_$(STA_STAGE)/hrl_top.v \
	    HRL_TOP_JSON=$(STA_ROOT)/$*_$(STA_STAGE)/hrl_top.json \
	    HRL_SDC=$(SYN_DIR)/constraint_$(call lower,$*).sdc \
	    HRL_PNR_ROOT=$(STA_PNR_ROOT) HRL_SYNTH_ROOT=$(STA_SYNTH_ROOT) \
	    HRL_OUT=$(STA_ROOT)/$*_$(STA_STAGE) \
	    $(STA) -no_init -no_splash -exit $(SYN_DIR)/hrl_sta_top.tcl \
	    > $(STA_ROOT)/$*_$(STA_STAGE)/sta_$$corner.log 2>&1 || status=1; \
	  if test -s $(STA_ROOT)/$*_$(STA_STAGE)/summary_$$corner.txt; then \
	    cat $(STA_ROOT)/$*_$(STA_STAGE)/summary_$$corner.txt; \
	  else \
	    echo "FAIL build $* $$corner: no summary, see $(STA_ROOT)/$*_$(STA_STAGE)/sta_$$corner.log"; \
	    status=1; \
	  fi; \
	  echo; \
	done; \
	exit $$status

# Memory macros by shape, from elaboration alone. The shapes used must be exactly
# those that the build's config lists.
MACRO_ROOT := $(HRL_ROOT)/build/macros
YOSYS ?= yosys
macro_libs = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib) \
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib

macros:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(MACRO_ROOT)
	@status=0; \
	for build in $(BUILDS); do \
	  lower=$$(echo $$build | tr FS fs); \
	  (cd $(HRL_ROOT) && TMPDIR=/tmp $(YOSYS) -q -l $(MACRO_ROOT)/$$build.log -p " \
	    read_liberty -lib $(macro_libs); \
	    read_slang -D SYNTHESIS -f rtl/hrl_$$lower.f --top hrl_top; \
	    hierarchy -top hrl_top; \
	    tee -q -o $(MACRO_ROOT)/$$build.txt stat"); \
	  counts=$$(awk '$$2 ~ /^fakeram7_/ {print $$1, $$2}' $(MACRO_ROOT)/$$build.txt); \
	  total=$$(echo "$$counts" | awk '{sum += $$1} END {print sum + 0}'); \
	  echo "$$build: $$total macros, $$(echo "$$counts" | paste -sd, - | sed 's/,/, /g')"; \
	  used=$$(echo "$$counts" | awk '{print $$2}' | sort -u | xargs); \
	  listed=$$(sed -n 's/^HRL_MACROS = //p' $(SYN_DIR)/config_$$lower.mk | tr ' ' '\n' | sort -u | xargs); \
	  if [ "$$used" != "$$listed" ]; then \
	    echo "FAIL build $$build uses $$used, config_$$lower.mk lists $$listed"; status=1; \
	  fi; \
	done; \
	exit $$status

# No clock-gate enable may depend on RAM read data in the same cycle. The input cone of every
# ICG enable, cut at flop outputs, must reach no macro and no rdata of a RAM wrapper.
GATE_AUDIT_ROOT := $(HRL_ROOT)/build/gate_audit
LIBERTY_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM

gate-audit: $(addprefix gate-audit-,$(BUILDS))

$(addprefix gate-audit-,$(BUILDS)): gate-audit-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GATE_AUDIT_ROOT)
	cd $(HRL_ROOT) && TMPDIR=/tmp yosys -q -l $(GATE_AUDIT_ROOT)/$*.log -p " \
	  read_liberty -lib $(wildcard $(LIBERTY_DIR)/fakeram7_*.lib) \
	    $(LIBERTY_DIR)/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib; \
	  read_slang -D SYNTHESIS -f rtl/hrl_$(call lower,$*).f --top hrl_top; \
	  hierarchy -check -top hrl_top; \
	  proc; \
	  flatten; \
	  opt_clean; \
	  select -assert-min 1 t:ICGx1_ASAP7_75t_R; \
	  select -assert-min 1 t:ICGx4_ASAP7_75t_R; \
	  select -set cone t:ICGx1_ASAP7_75t_R %ci1:+ICGx1_ASAP7_75t_R[ENA] \
	    t:ICGx4_ASAP7_75t_R %ci1:+ICGx4_ASAP7_75t_R[ENA] %u \
	    %ci*:-\$$dff[Q]:-\$$adff[Q]:-\$$dffe[Q]:-\$$adffe[Q]:-\$$sdff[Q]:-\$$sdffe[Q]:-\$$aldff[Q]:-\$$dffsr[Q]; \
	  select -assert-none @cone t:fakeram7_* %i; \
	  select -assert-none @cone w:*.rdata %i"
	@echo "gate-audit $*: no clock-gate enable depends on RAM read data"

# standard cells and macros per module
pnr-cells: $(addprefix pnr-cells-,$(BUILDS))

$(addprefix pnr-cells-,$(BUILDS)): pnr-cells-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(CELLS_ROOT)/$*
	mkdir -p $(CELLS_ROOT)/$*
	cd $(CELLS_ROOT)/$* && $(call cells_flow,$*) \
	  $(CELLS_ROOT)/$*/results/asap7/hrl_$(call lower,$*)/base/1_2_yosys.v > $(CELLS_ROOT)/$*/flow.log 2>&1
	@printf '%-5s %-24s %9s %9s %7s\n' build module instances cells macros
	@awk -v build=$* -f $(SYN_DIR)/hrl_cells.awk \
	  $(CELLS_ROOT)/$*/reports/asap7/hrl_$(call lower,$*)/base/synth_stat.txt

clean:
	rm -rf $(addprefix $(SYN_ROOT)/,$(SYNTH_RUNS)) $(PNR_ROOT) $(CELLS_ROOT)
