MUL_OUT := $(BUILD)/mul
MUL_DIR := dv/unit/mul
MUL_LATENCY_SEEDS := 1 2 3 4 5 7 32 33 34
MUL_FORMAL_TASKS := plain_m4 plain_m6 plain_m16 hide_m16 hide_m16_wrap hide_m17 reach_hide

.PHONY: test-mul formal-mul
UNIT_TESTS += test-mul

$(MUL_OUT)/cases/.done: $(MUL_DIR)/mul_cases.py $(MUL_DIR)/cases.txt | venv
	mkdir -p $(MUL_OUT)/cases
	$(PYTHON) $(MUL_DIR)/mul_cases.py --table $(MUL_DIR)/cases.txt --out $(MUL_OUT)/cases
	touch $@

test-mul: venv $(MUL_OUT)/cases/.done
	@fail=0; \
	while read -r run case seed args; do \
	  case "$$run" in ''|'#'*) continue ;; esac; \
	  rm -f $(MUL_OUT)/sim/dpk_mul_tb.$$seed.log; \
	  $(SIM) $(MUL_OUT)/sim dpk_mul_tb $$seed -f $(MUL_DIR)/tb.f \
	    +case=$(MUL_OUT)/cases/$$case $$args || fail=1; \
	done < $(MUL_DIR)/runs.txt; \
	$(PYTHON) $(MUL_DIR)/latency.py \
	  $(foreach seed,$(MUL_LATENCY_SEEDS),$(MUL_OUT)/sim/dpk_mul_tb.$(seed).log) || fail=1; \
	exit $$fail

# k-induction, so each proof holds for sweeps of any length; two tasks at a time
formal-mul:
	mkdir -p $(MUL_OUT)/formal
	rm -f $(MUL_OUT)/formal/*.rc
	@echo $(MUL_FORMAL_TASKS) | tr ' ' '\n' | xargs -P 2 -I{} sh -c \
	  'sby -f -d $(MUL_OUT)/formal/{} dv/formal/mul/sweep.sby {} > $(MUL_OUT)/formal/{}.log 2>&1; \
	   echo "{}: exit $$?" > $(MUL_OUT)/formal/{}.rc'; \
	fail=0; \
	for task in $(MUL_FORMAL_TASKS); do \
	  grep -h "DONE" $(MUL_OUT)/formal/$$task.log || echo "$$task: no result"; \
	  grep -q "exit 0" $(MUL_OUT)/formal/$$task.rc || fail=1; \
	done; \
	exit $$fail
