FORMAL_OUT := $(abspath $(BUILD_DIR)/formal)
FORMAL_TASKS := prove cover

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_OUT)
	@for task in $(FORMAL_TASKS); do \
	  if (cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_OUT)/walk_$$task hrl_walk.sby $$task) \
	      > $(FORMAL_OUT)/walk_$$task.log 2>&1; then status=0; else status=1; fi; \
	  echo "walk $$task: $$(grep -m1 -oE 'DONE \(.*\)' $(FORMAL_OUT)/walk_$$task.log || echo 'no result')"; \
	  test $$status -eq 0 || exit 1; \
	done
