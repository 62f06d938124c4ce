MUL_OUT := $(BUILD)/mul
MUL_DIR := dv/unit/mul
MUL_LATENCY_SEEDS := 1 2 3 4 5 7 32 33 34
# sweep proofs by k-induction, so that each holds for sweeps of any length, run by dv/formal/formal.mk
MUL_FORMAL_TASKS := plain_m4 plain_m6 plain_m16 hide_m16 hide_m16_wrap hide_m17 reach_hide

.PHONY: test-mul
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
