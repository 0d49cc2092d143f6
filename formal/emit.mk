FORMAL_OUT ?= $(abspath $(BUILD_DIR)/formal)

# Jobs are written as sby file and task, the file named without its hrl_ prefix. The jobs of each
# list run one after the other and the three lists side by side, so emit adds no more than three
# solver processes to make formal. The order list takes the longest.
EMIT_FORMAL_ORDER := emit_order:prove emit_order:cover
EMIT_FORMAL_FRAMES := emit:prove emit:cover
EMIT_FORMAL_RESPONSE := emit_order:response_prove
EMIT_FORMAL_FULL := emit:records emit:cover_frame

.PHONY: formal-emit formal-emit-full formal-emit-faults

emit_formal_jobs = for job in $(1); do \
	  name=$${job%%:*}; task=$${job\#\#*:}; \
	  (cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_OUT)/$${name}_$$task hrl_$$name.sby $$task \
	      > $(FORMAL_OUT)/$${name}_$$task.log 2>&1); \
	done

# Each line names what its result means. PASS needs a k-induction proof in prove mode or every
# cover reached in cover mode. A bounded pass prints BOUNDED and anything else FAIL, and both fail
# the target. The order covers start from any state that meets every check, not from reset, and
# the response proof stands only with the order proof, whose results it assumes.
emit_formal_report = status=0; \
	for job in $(1); do \
	  name=$${job%%:*}; task=$${job\#\#*:}; log=$(FORMAL_OUT)/$${name}_$$task.log; \
	  sby=formal/hrl_$$name.sby; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$log 2> /dev/null | head -n 1); \
	  mode=$$(sed -n "s/^$$task: mode \([a-z]*\)$$/\1/p" $$sby); \
	  depth=$$(sed -n "s/^$$task: depth \([0-9]*\)$$/\1/p" $$sby); \
	  step=$$(sed -n 's/.*Reached cover statement in step \([0-9]*\).*/\1/p' $$log 2> /dev/null \
	      | sort -n | tail -n 1); \
	  case $$job:$$mode:$$result in \
	    emit_order:response_prove:prove:PASS) \
	      note="unbounded, $$depth-induction on the results of emit order prove"; \
	      grep -q 'successful proof by k-induction' $$log \
	          || { result=FAIL; note="no k-induction proof, see $$log"; }; \
	      grep -q 'successful proof by k-induction' $(FORMAL_OUT)/emit_order_prove.log 2> /dev/null \
	          || { result=FAIL; note="emit order prove, on which it rests, has no proof"; };; \
	    *:prove:PASS) \
	      note="unbounded, $$depth-induction from every state that meets all assertions"; \
	      grep -q 'successful proof by k-induction' $$log \
	          || { result=FAIL; note="no k-induction proof, see $$log"; };; \
	    *:bmc:PASS) \
	      result=BOUNDED; note="no failure in $$depth cycles from reset, not a proof";; \
	    emit_order:cover:cover:PASS) \
	      note="reachability from states that meet every check, every cover reached by step $$step";; \
	    *:cover:PASS) \
	      note="reachability only, scenario complete at step $$step";; \
	    *) note="sby result $${result:-missing}, see $$log"; result=FAIL;; \
	  esac; \
	  echo "$$(echo $$name | tr _ ' ') $$task: $$result, $$note"; \
	  [ "$$result" = PASS ] || status=1; \
	done; \
	exit $$status

formal-emit:
	@mkdir -p $(FORMAL_OUT)
	@($(call emit_formal_jobs,$(EMIT_FORMAL_ORDER))) & ($(call emit_formal_jobs,$(EMIT_FORMAL_FRAMES))) & \
	  ($(call emit_formal_jobs,$(EMIT_FORMAL_RESPONSE))) & wait
	@$(call emit_formal_report,$(EMIT_FORMAL_ORDER) $(EMIT_FORMAL_RESPONSE) $(EMIT_FORMAL_FRAMES))

# the watched frame's record proof and the deep cover take about 13 minutes each
formal-emit-full:
	@mkdir -p $(FORMAL_OUT)
	@for job in $(EMIT_FORMAL_FULL); do ($(call emit_formal_jobs,$$job)) & done; wait
	@$(call emit_formal_report,$(EMIT_FORMAL_FULL))

# the deliberate faults of formal/emit_order_faults.md, one after the other, outside CI
formal-emit-faults:
	@mkdir -p $(FORMAL_OUT)
	@TMPDIR=/tmp $(PYTHON) formal/emit_order_faults.py --out $(FORMAL_OUT)/faults
