# line, branch and cover-point coverage of every case in both builds, merged from the runs of
# make test, whose benches carry the line coverage
COV_ROOT := $(BUILD_DIR)/coverage
COV_WAIVERS := dv/coverage_waivers.txt

.PHONY: coverage

# A case without a passing result or a coverage file fails the summary, so coverage never
# passes on the data of an incomplete or older run.
coverage: tools
	@rm -rf $(COV_ROOT)
	@mkdir -p $(COV_ROOT)
	@for build in $(BUILDS); do \
	  files=$$(ls $(CASE_ROOT)/$$build/*/coverage.dat 2> /dev/null || true); \
	  [ -n "$$files" ] || { echo "no coverage data of build $$build under $(CASE_ROOT), run make test first"; exit 1; }; \
	  verilator_coverage --write $(COV_ROOT)/$$build.dat $$files; \
	done
	verilator_coverage --annotate $(COV_ROOT)/annotate --annotate-min 1 \
	  $(foreach build,$(BUILDS),$(COV_ROOT)/$(build).dat) > /dev/null
	$(PYTHON) dv/coverage_summary.py --waivers $(COV_WAIVERS) --cases $(CASE_ROOT) \
	  --results $(RESULT_ROOT) --out $(COV_ROOT)/summary.txt \
	  $(foreach build,$(BUILDS),$(build)=$(COV_ROOT)/$(build).dat)
