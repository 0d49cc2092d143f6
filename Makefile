SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

BUILDS := F S
BUILD_DIR := build
CASE_ROOT := $(BUILD_DIR)/cases
SIM_ROOT := $(BUILD_DIR)/sim
RESULT_ROOT := $(BUILD_DIR)/results
ELAB_ROOT := $(BUILD_DIR)/elab
LINT_ROOT := $(BUILD_DIR)/lint

JOBS ?= $(shell nproc)
SEED ?= 0
CASE_TIMEOUT ?= 3600
KNOWN_FAILURES := dv/tests/known_failures.txt

# unit testbenches, each with a run target in its own folder
UNIT_BENCHES := walk emit

# keep python caches out of the source tree
export PYTHONDONTWRITEBYTECODE := 1

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

filelist = rtl/hrl_$(shell echo $(1) | tr FS fs).f

RTL_SOURCES := $(wildcard rtl/*.sv rtl/*.f)
TB_SOURCES := $(wildcard dv/tb/*.sv dv/checkers/*.sv)

# hrl_hitbuf is not part of build S, so the checkers that name it are left out
CHECKERS_F := $(wildcard dv/checkers/*.sv)
CHECKERS_S := $(filter-out %/hrl_hitbuf_checker.sv %/hrl_power_payload_checker.sv,$(CHECKERS_F))

# the case runs of make test carry line coverage, so make coverage only merges their data
LINE_COVERAGE ?= --coverage-line

VERILATOR_SIM_FLAGS := --binary --timing --assert --coverage-user $(LINE_COVERAGE) \
	--timescale 1ns/1ps --x-initial unique --x-assign unique \
	-j $(JOBS) --top-module hrl_tb -o Vhrl_tb

LIBERTY_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
LIBERTY_FILES = $(addprefix $(LIBERTY_DIR)/,fakeram7_2048x39.lib fakeram7_128x64.lib fakeram7_256x32.lib asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib)

.PHONY: all lint test elab tools cases sims runs labels records inits pytest units covers figures \
	summary clean \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix cases-,$(BUILDS)) \
	$(addprefix unit-,$(UNIT_BENCHES))

all: lint test elab

tools:
	@for tool in $(VERILATOR) verilator_coverage $(SLANG) $(YOSYS) $(PYTHON) timeout cksum; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# lint
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%: tools
	@mkdir -p $(LINT_ROOT)
	$(VERILATOR) --lint-only -Wall -f $(call filelist,$*) --top-module hrl_top \
	  2>&1 | tee $(LINT_ROOT)/verilator_$*.log
	$(SLANG) -f $(call filelist,$*) --top hrl_top -Werror 2>&1 | tee $(LINT_ROOT)/slang_$*.log

# simulation
test: tools
	@rm -rf $(RESULT_ROOT)
	$(MAKE) --no-print-directory -j$(JOBS) cases sims
	$(MAKE) --no-print-directory -j$(JOBS) runs labels records inits pytest units
	$(MAKE) --no-print-directory covers figures
	$(MAKE) --no-print-directory summary

cases: $(addprefix cases-,$(BUILDS))

# one model process per case, the long cases first, each marked for the order of the runs
$(addprefix cases-,$(BUILDS)): cases-%:
	@rm -rf $(CASE_ROOT)/$*
	@mkdir -p $(CASE_ROOT)/$*
	$(PYTHON) dv/model/hrl_mkcases.py --build $* --list | sort -k2,2r > $(CASE_ROOT)/$*/list.txt
	cut -d' ' -f1 $(CASE_ROOT)/$*/list.txt \
	  | xargs -P $(JOBS) -I{} $(PYTHON) dv/model/hrl_mkcases.py --build $* --out $(CASE_ROOT)/$* {}
	@sed -n 's/ long$$//p' $(CASE_ROOT)/$*/list.txt | xargs -I{} touch $(CASE_ROOT)/$*/{}/long

sims: $(foreach build,$(BUILDS),$(SIM_ROOT)/$(build)/Vhrl_tb)

$(SIM_ROOT)/%/Vhrl_tb: $(RTL_SOURCES) $(TB_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(@D) -f $(call filelist,$*) \
	  $(CHECKERS_$*) dv/tb/hrl_tb.sv > $(@D)/build.log 2>&1 \
	  || { grep -A4 -E '%(Error|Warning)' $(@D)/build.log | head -40; exit 1; }

# the long cases first and each group by stimulus size, so that no long run starts last
SIZED_STIMULI = $(shell ls -S $(CASE_ROOT)/*/*/stim.txt 2> /dev/null)
LONG_STIMULI = $(filter $(patsubst %/long,%/stim.txt,$(wildcard $(CASE_ROOT)/*/*/long)),$(SIZED_STIMULI))
CASE_STIMULI = $(LONG_STIMULI) $(filter-out $(LONG_STIMULI),$(SIZED_STIMULI))
CASE_RESULTS = $(patsubst $(CASE_ROOT)/%/stim.txt,$(RESULT_ROOT)/%.sim,$(CASE_STIMULI))
LABEL_RESULTS = $(patsubst $(CASE_ROOT)/%/stim.txt,$(RESULT_ROOT)/%.label,$(CASE_STIMULI))
RECORD_RESULTS = $(patsubst $(CASE_ROOT)/%/stim.txt,$(RESULT_ROOT)/%.records,$(CASE_STIMULI))

# cases run again from all-zero and all-one flop and RAM state, both builds
INIT_CASES := smoke random_mix double_abort reset_fill
INIT_RESULTS = $(foreach build,$(BUILDS),$(patsubst %,$(RESULT_ROOT)/$(build)/%.init,$(INIT_CASES)))

# A DRAIN_MAX write meets a drain as a DRAIN_LAST read in the same cycle of a run with the same
# seed sees it, so these cases run first with such reads in place of their writes.
PROBE_CASES := ctl_drain_clear

runs: $(CASE_RESULTS)
labels: $(LABEL_RESULTS)
records: $(RECORD_RESULTS)
inits: $(INIT_RESULTS)

# Each case gets its own seed, input gap and output stall from a hash of its name and SEED, so a
# rerun is reproducible and the cases together cover several traffic shapes.
case_options = seed=$$(printf '%s %s' '$*' '$(SEED)' | cksum | cut -d' ' -f1); \
	seed=$$((seed % 1000000 + 1)); gap=$$((seed % 4 * 10)); stall=$$((seed / 4 % 4 * 20)); \
	burst=$$((seed / 16 % 2 * 3000)); \
	options="+seed=$$seed +gap=$$gap +stall=$$stall +stall_burst=$$burst"

$(RESULT_ROOT)/%.sim:
	@mkdir -p $(@D)
	@build=$(firstword $(subst /, ,$*)); case_dir=$(CASE_ROOT)/$*; log=$$case_dir/sim.log; \
	$(case_options); probe=; \
	echo "run $* seed $$seed gap $$gap stall $$stall burst $$burst"; \
	if [ -n "$(filter $(notdir $*),$(PROBE_CASES))" ]; then \
	  probe=$$case_dir/drain_probe.txt; log=$$case_dir/sim_probe.log; \
	  timeout $(CASE_TIMEOUT) $(SIM_ROOT)/$$build/Vhrl_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +verilator+coverage+file+$$case_dir/coverage_probe.dat +case=$$case_dir $$options \
	    +out=$$case_dir/out_probe.txt +beats=$$case_dir/beats_probe.txt +drain_probe_out=$$probe \
	    > $$log 2>&1 || true; \
	fi; \
	if [ -n "$$probe" ] && ! grep -q '^PASS ' $$log; then \
	  reason=$$(grep -m1 -E '^FAIL |Assertion failed|%Error' $$log | cut -c1-200 || true); \
	  echo "FAIL probe run: $${reason:-no PASS line, see $$log}" > $@; \
	elif log=$$case_dir/sim.log; timeout $(CASE_TIMEOUT) $(SIM_ROOT)/$$build/Vhrl_tb \
	    +verilator+rand+reset+2 +verilator+seed+$$seed +verilator+coverage+file+$$case_dir/coverage.dat \
	    +case=$$case_dir $$options +beats=$$case_dir/beats.txt $${probe:++drain_probe_in=$$probe} \
	    > $$log 2>&1 && grep -q '^PASS ' $$log; then \
	  if [ -n "$$probe" ] && ! cmp -s $$case_dir/beats_probe.txt $$case_dir/beats.txt; then \
	    echo "FAIL the output beats of the probe run differ from those of the run with writes" > $@; \
	  else \
	    echo PASS > $@; \
	  fi; \
	else \
	  reason=$$(grep -m1 -E '^FAIL |Assertion failed|%Error' $$log | cut -c1-240 || true); \
	  echo "FAIL $${reason:-no PASS line, see $$log}" > $@; \
	fi

# The same case from all-zero and all-one state, with the seed and traffic of the random run, must
# give the same output beats in the same cycles. Any difference is a reset or INIT defect.
$(RESULT_ROOT)/%.init: $(RESULT_ROOT)/%.sim
	@build=$(firstword $(subst /, ,$*)); case_dir=$(CASE_ROOT)/$*; $(case_options); \
	result=PASS; \
	[ "$$(cut -d' ' -f1 $<)" = PASS ] || result="FAIL the run from random state failed"; \
	for state in zero one; do \
	  [ "$$result" = PASS ] || break; \
	  mode=$$([ $$state = zero ] && echo 0 || echo 1); log=$$case_dir/sim_$$state.log; \
	  if ! { timeout $(CASE_TIMEOUT) $(SIM_ROOT)/$$build/Vhrl_tb +verilator+rand+reset+$$mode \
	      +verilator+seed+$$seed +verilator+coverage+file+$$case_dir/coverage_$$state.dat \
	      +case=$$case_dir $$options +out=$$case_dir/out_$$state.txt \
	      +beats=$$case_dir/beats_$$state.txt > $$log 2>&1 && grep -q '^PASS ' $$log; }; then \
	    reason=$$(grep -m1 -E '^FAIL |Assertion failed|%Error' $$log | cut -c1-200 || true); \
	    result="FAIL run from all-$$state state: $${reason:-no PASS line, see $$log}"; \
	  elif ! cmp -s $$case_dir/beats.txt $$case_dir/beats_$$state.txt; then \
	    result="FAIL all-$$state state against random state, $$(paste -d'|' $$case_dir/beats.txt \
	      $$case_dir/beats_$$state.txt | awk -F'|' -v state=$$state '$$1 != $$2 { \
	        print "output beat " NR ": expected (cycle epoch data last) " ($$1 == "" ? "none" : $$1) \
	          ", seen from all-" state " " ($$2 == "" ? "none" : $$2); exit }')"; \
	  fi; \
	done; \
	echo "init $*: $$result"; \
	echo "$$result" > $@

$(RESULT_ROOT)/%.label: $(RESULT_ROOT)/%.sim
	@build=$(firstword $(subst /, ,$*)); case_dir=$(CASE_ROOT)/$*; log=$$case_dir/label.log; \
	if $(PYTHON) dv/model/hrl_label_check.py --build $$build $$case_dir > $$log 2>&1; then \
	  echo PASS > $@; \
	else \
	  echo "FAIL $$(tail -n 1 $$log | cut -c1-240)" > $@; \
	fi

# The records are recomputed from the stimulus for the block output and for the model stream. An
# S case is also compared with the F output of the same case, so it waits for that run.
$(RESULT_ROOT)/%.records: $(RESULT_ROOT)/%.sim
	@build=$(firstword $(subst /, ,$*)); case_dir=$(CASE_ROOT)/$*; log=$$case_dir/records.log; \
	reference=$(CASE_ROOT)/F/$(notdir $*); options=; \
	if [ $$build = S ] && [ -d $$reference ]; then options="--reference $$reference"; fi; \
	failures=; : > $$log; \
	for output in out.txt expected.txt; do \
	  if ! $(PYTHON) dv/model/hrl_record_check.py --build $$build --output $$output $$options \
	      $$case_dir >> $$log 2>&1; then \
	    failures="$$failures$${failures:+; }$$(tail -n 1 $$log)"; \
	  fi; \
	done; \
	if [ -z "$$failures" ]; then \
	  echo PASS > $@; \
	else \
	  echo "FAIL $$(echo "$$failures" | cut -c1-240)" > $@; \
	fi

$(foreach stim,$(wildcard $(CASE_ROOT)/S/*/stim.txt),$(if $(wildcard $(subst /S/,/F/,$(stim))),\
  $(eval $(RESULT_ROOT)/S/$(notdir $(patsubst %/stim.txt,%,$(stim))).records: \
    $(RESULT_ROOT)/F/$(notdir $(patsubst %/stim.txt,%,$(stim))).sim)))

pytest:
	@mkdir -p $(RESULT_ROOT)
	@if $(PYTHON) -m pytest -q -p no:cacheprovider dv/model > $(RESULT_ROOT)/pytest.log 2>&1; then \
	  echo PASS > $(RESULT_ROOT)/pytest.self; \
	else \
	  echo "FAIL $$(tail -n 1 $(RESULT_ROOT)/pytest.log)" > $(RESULT_ROOT)/pytest.self; \
	fi
	@tail -n 1 $(RESULT_ROOT)/pytest.log

units: $(addprefix unit-,$(UNIT_BENCHES))

$(addprefix unit-,$(UNIT_BENCHES)): unit-%:
	@mkdir -p $(RESULT_ROOT)
	@if $(MAKE) --no-print-directory -C dv/tests/$* run OUT=$(abspath $(BUILD_DIR))/$* \
	    > $(RESULT_ROOT)/$*.log 2>&1; then \
	  echo PASS > $(RESULT_ROOT)/$*.unit; \
	else \
	  echo "FAIL $$(grep -m1 -E 'FAIL|Error' $(RESULT_ROOT)/$*.log | cut -c1-240)" > $(RESULT_ROOT)/$*.unit; \
	fi
	@cat $(RESULT_ROOT)/$*.log

# cover counts of the top checker, summed over the cases of each build
covers:
	@for build in $(BUILDS); do \
	  files=$$(ls $(CASE_ROOT)/$$build/*/coverage.dat 2> /dev/null || true); \
	  [ -n "$$files" ] || continue; \
	  verilator_coverage --write $(RESULT_ROOT)/coverage_$$build.dat $$files; \
	  sed -n "s/.*\x01h\x02[^']*u_hrl_top_checker\.\([a-z_0-9]*\)' \([0-9]*\)$$/\1 \2/p" \
	    $(RESULT_ROOT)/coverage_$$build.dat | sort | while read -r name count; do \
	    printf 'cover %s %-28s %s\n' $$build $$name $$count; \
	  done; \
	done

# throughput and power figures printed by the simulations
figures:
	@for build in $(BUILDS); do \
	  for log in $$(ls $(CASE_ROOT)/$$build/*/sim.log 2> /dev/null); do \
	    grep -E '^(throughput|power) ' $$log | sed "s/^/$$build /" || true; \
	  done; \
	done > $(RESULT_ROOT)/figures.txt
	@cat $(RESULT_ROOT)/figures.txt

# A failure named in the known-failure list (build/case or case, with .kind for one kind of result,
# then the reason) is reported but does not fail the target.
summary:
	@passed=0; failed=0; known=0; \
	for result in $$(find $(RESULT_ROOT) -name '*.sim' -o -name '*.label' -o -name '*.records' -o -name '*.init' \
	    -o -name '*.self' -o -name '*.unit' | sort); do \
	  name=$${result#$(RESULT_ROOT)/}; name=$${name%.*}; kind=$${result##*.}; \
	  status=$$(cut -d' ' -f1 $$result); \
	  if [ "$$status" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  elif [ -f $(KNOWN_FAILURES) ] \
	      && grep -qE "^($$name|$${name#*/})(\.$$kind)?( |$$)" $(KNOWN_FAILURES); then \
	    known=$$((known + 1)); echo "known failure $$kind $$name: $$(cut -d' ' -f2- $$result)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$kind $$name: $$(cut -d' ' -f2- $$result)"; \
	  fi; \
	done; \
	echo "known failures: $$known"; \
	echo "$$passed passed, $$failed failed" | tee $(RESULT_ROOT)/summary.txt; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# elaboration for synthesis, where read_slang flattens the design, so latches of the clock gate
# are told apart by their source file
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: tools
	@[ -n "$${FLOW_HOME:-}" ] && [ -d "$(LIBERTY_DIR)" ] || { echo "FLOW_HOME does not point at the flow"; exit 1; }
	@mkdir -p $(ELAB_ROOT)
	TMPDIR=/tmp $(YOSYS) -q -l $(ELAB_ROOT)/$*.log -p " \
	  read_liberty -lib $(LIBERTY_FILES); \
	  read_slang -D SYNTHESIS -f $(call filelist,$*) --top hrl_top; \
	  hierarchy -check -top hrl_top; \
	  proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr %u a:src=*hrl_clkgate.sv* %d; \
	  flatten; \
	  check -assert"
	@echo "elab $*: no latch outside hrl_clkgate, no loop, no undriven or multiply driven net"

clean:
	rm -rf $(CASE_ROOT) $(SIM_ROOT) $(RESULT_ROOT) $(ELAB_ROOT) $(LINT_ROOT) $(COV_ROOT) \
	  $(addprefix $(BUILD_DIR)/,$(UNIT_BENCHES))

-include dv/mutants/mutants.mk formal/formal.mk formal/emit.mk dv/coverage.mk syn/power.mk dv/gls/gls.mk

# full-size synthesis and slow-corner timing, outside CI
.PHONY: synth
synth:
	$(MAKE) -C syn synth

# layouts of every unit of both builds, with the gate-level test and the timing of the assembled
# block on the routed units, outside CI
.PHONY: pnr
pnr:
	$(MAKE) -C syn pnr
