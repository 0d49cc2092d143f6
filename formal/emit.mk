FORMAL_OUT ?= $(abspath $(BUILD_DIR)/formal)
EMIT_FORMAL_TASKS := prove cluster cover
EMIT_FORMAL_FULL_TASKS := records cover_frame

.PHONY: formal-emit formal-emit-full

# The tasks run at once. The cluster task is bounded, so its line gives the depth and never
# reads as a pass; any other result but PASS fails.
emit_formal_run = \
	mkdir -p $(FORMAL_OUT); \
	for task in $(1); do \
	  (cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_OUT)/emit_$$task hrl_emit.sby $$task \
	      > $(FORMAL_OUT)/emit_$$task.log 2>&1) & \
	done; wait; \
	status=0; \
	for task in $(1); do \
	  log=$(FORMAL_OUT)/emit_$$task.log; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$log | head -n 1); \
	  case $$task:$$result in \
	    prove:PASS|records:PASS) \
	      depth=$$(sed -n "s/^$$task: depth \([0-9]*\)$$/\1/p" formal/hrl_emit.sby); \
	      note="unbounded, $$depth-induction from every state that meets all assertions"; \
	      grep -q 'successful proof by k-induction' $$log || { result=UNKNOWN; note="not proved, see $$log"; };; \
	    cluster:PASS) \
	      depth=$$(sed -n 's/^cluster: depth \([0-9]*\)$$/\1/p' formal/hrl_emit.sby); \
	      result=BOUNDED; \
	      note="no failure in $$depth cycles from reset, not a proof";; \
	    cover:PASS|cover_frame:PASS) \
	      step=$$(sed -n 's/.*Reached cover statement in step \([0-9]*\).*/\1/p' $$log | tail -n 1); \
	      note="reachability only, scenario complete at step $$step";; \
	    *) note="see $$log";; \
	  esac; \
	  echo "emit $$task: $${result:-no result}, $$note"; \
	  case $$result in PASS|BOUNDED) ;; *) status=1;; esac; \
	done; \
	exit $$status

formal-emit:
	@$(call emit_formal_run,$(EMIT_FORMAL_TASKS))

# the watched frame's record proof and the deep cover take about 13 minutes each
formal-emit-full:
	@$(call emit_formal_run,$(EMIT_FORMAL_FULL_TASKS))
