MUL_OUT := $(BUILD)/mul
MUL_DIR := dv/unit/mul
MUL_LATENCY_SEEDS := 1 2 3 4 5 7 32 33 34
MUL_FORMAL_TASKS := reach prove1 prove44 prove0 prove_m4 prove_m6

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

formal-mul:
	mkdir -p $(MUL_OUT)/formal
	@pids=""; \
	for task in $(MUL_FORMAL_TASKS); do \
	  sby -f -d $(MUL_OUT)/formal/$$task dv/formal/mul/sweep.sby $$task \
	    > $(MUL_OUT)/formal/$$task.log 2>&1 & pids="$$pids $$!"; \
	done; \
	fail=0; \
	for pid in $$pids; do wait $$pid || fail=1; done; \
	for task in $(MUL_FORMAL_TASKS); do grep -h "DONE" $(MUL_OUT)/formal/$$task.log; done; \
	exit $$fail
