# mutation run: each row of dv/mutants/table.md on its own copy of rtl/ under $(BUILD_DIR)/mutants
MUTANT_ROOT := $(BUILD_DIR)/mutants

.PHONY: mutants

mutants: tools
	$(PYTHON) dv/mutants/run.py --out $(MUTANT_ROOT) --jobs $(JOBS)
