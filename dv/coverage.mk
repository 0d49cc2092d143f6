# line, branch and cover-point coverage of every case in both builds
COV_ROOT := $(BUILD_DIR)/coverage
COV_CASE_ROOT := $(COV_ROOT)/cases
COV_SIM_ROOT := $(COV_ROOT)/sim
COV_RUN_ROOT := $(COV_ROOT)/runs
COV_WAIVERS := dv/coverage_waivers.txt

.PHONY: coverage coverage-cases coverage-sims coverage-runs

coverage: tools
	@rm -rf $(COV_CASE_ROOT) $(COV_RUN_ROOT)
	$(MAKE) --no-print-directory coverage-cases coverage-sims
	$(MAKE) --no-print-directory -j$(JOBS) coverage-runs
	@for build in $(BUILDS); do \
	  verilator_coverage --write $(COV_ROOT)/$$build.dat $(COV_RUN_ROOT)/$$build/*.dat; \
	done
	@rm -rf $(COV_ROOT)/annotate
	verilator_coverage --annotate $(COV_ROOT)/annotate --annotate-min 1 \
	  $(foreach build,$(BUILDS),$(COV_ROOT)/$(build).dat) > /dev/null
	$(PYTHON) dv/coverage_summary.py --waivers $(COV_WAIVERS) --runs $(COV_RUN_ROOT) \
	  --out $(COV_ROOT)/summary.txt $(foreach build,$(BUILDS),$(build)=$(COV_ROOT)/$(build).dat)

coverage-cases:
	@for build in $(BUILDS); do \
	  $(PYTHON) dv/model/hrl_mkcases.py --build $$build --out $(COV_CASE_ROOT)/$$build > /dev/null; \
	done

coverage-sims: $(foreach build,$(BUILDS),$(COV_SIM_ROOT)/$(build)/Vhrl_tb)

$(COV_SIM_ROOT)/%/Vhrl_tb: $(RTL_SOURCES) $(TB_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --coverage-line -Mdir $(@D) -f $(call filelist,$*) \
	  $(CHECKERS_$*) dv/tb/hrl_tb.sv > $(@D)/build.log 2>&1 \
	  || { grep -A4 -E '%(Error|Warning)' $(@D)/build.log | head -40; exit 1; }

COV_RUNS = $(patsubst $(COV_CASE_ROOT)/%/stim.txt,$(COV_RUN_ROOT)/%.dat,$(wildcard $(COV_CASE_ROOT)/*/*/stim.txt))

coverage-runs: $(COV_RUNS)

# the same seed, gap, stall and burst per case as in the test target
$(COV_RUN_ROOT)/%.dat:
	@mkdir -p $(@D)
	@build=$(firstword $(subst /, ,$*)); case_dir=$(COV_CASE_ROOT)/$*; log=$(@:.dat=.log); \
	seed=$$(printf '%s %s' '$*' '$(SEED)' | cksum | cut -d' ' -f1); seed=$$((seed % 1000000 + 1)); \
	gap=$$((seed % 4 * 10)); stall=$$((seed / 4 % 4 * 20)); burst=$$((seed / 16 % 2 * 3000)); \
	rm -f $(@:.dat=.fail); \
	if ! timeout $(CASE_TIMEOUT) $(COV_SIM_ROOT)/$$build/Vhrl_tb +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +verilator+coverage+file+$@ +case=$$case_dir +out=$(@:.dat=.out) \
	    +seed=$$seed +gap=$$gap +stall=$$stall +stall_burst=$$burst > $$log 2>&1 \
	    || ! grep -q '^PASS ' $$log; then \
	  echo "coverage run $* failed, see $$log"; touch $(@:.dat=.fail); \
	fi; \
	touch $@
