MUL_OUT := $(BUILD)/mul
MUL_DIR := dv/unit/mul
MUL_LATENCY_RUNS := hqc1_s1 hqc1_s2 hqc1_s3 hqc1w hqc3 hqc5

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
	  rm -f $(MUL_OUT)/$$run/dpk_mul_tb.$$seed.log; \
	  $(SIM) $(MUL_OUT)/$$run dpk_mul_tb $$seed -f $(MUL_DIR)/tb.f \
	    +case=$(MUL_OUT)/cases/$$case $$args || fail=1; \
	done < $(MUL_DIR)/runs.txt; \
	$(PYTHON) $(MUL_DIR)/latency.py $(addprefix $(MUL_OUT)/,$(MUL_LATENCY_RUNS)) || fail=1; \
	exit $$fail

formal-mul:
	rm -rf $(MUL_OUT)/formal
	mkdir -p $(MUL_OUT)/formal
	sby -d $(MUL_OUT)/formal/bmc dv/formal/mul/sweep.sby bmc
