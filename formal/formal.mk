FORMAL_OUT := $(abspath $(BUILD_DIR)/formal)
WALK_FORMAL_TASKS := prove cover

.PHONY: formal formal-walk

# the walk and emit proofs run side by side
formal:
	@$(MAKE) --no-print-directory -j2 formal-walk formal-emit

# The tasks run at once. Each line names what its result means, and any result but PASS prints FAIL
# and fails.
formal-walk:
	@mkdir -p $(FORMAL_OUT)
	@for task in $(WALK_FORMAL_TASKS); do \
	  (cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_OUT)/walk_$$task hrl_walk.sby $$task \
	      > $(FORMAL_OUT)/walk_$$task.log 2>&1) & \
	done; wait
	@status=0; \
	for task in $(WALK_FORMAL_TASKS); do \
	  log=$(FORMAL_OUT)/walk_$$task.log; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$log | head -n 1); \
	  case $$task:$$result in \
	    prove:PASS) \
	      depth=$$(sed -n 's/^prove: depth \([0-9]*\)$$/\1/p' formal/hrl_walk.sby); \
	      note="unbounded, $$depth-induction from every state that meets all assertions"; \
	      grep -q 'successful proof by k-induction' $$log \
	          || { result=FAIL; note="no k-induction proof, see $$log"; };; \
	    cover:PASS) \
	      step=$$(sed -n 's/.*Reached cover statement in step \([0-9]*\).*/\1/p' $$log | tail -n 1); \
	      note="reachability only, scenario complete at step $$step";; \
	    *) note="sby result $${result:-missing}, see $$log"; result=FAIL;; \
	  esac; \
	  echo "walk $$task: $$result, $$note"; \
	  [ "$$result" = PASS ] || status=1; \
	done; \
	exit $$status
