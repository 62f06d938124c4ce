KECCAK_OUT := $(BUILD)/keccak
KECCAK_SEEDS := 1 2

.PHONY: test-keccak
UNIT_TESTS += test-keccak

test-keccak: venv
	mkdir -p $(KECCAK_OUT)
	$(SIM) $(KECCAK_OUT) dpk_hpc3_tb 1 -f dv/unit/keccak/hpc3.f
	$(PYTHON) dv/unit/keccak/keccak_cases.py --seed 1 --out $(KECCAK_OUT)/cases.hex
	for seed in $(KECCAK_SEEDS); do \
	  $(SIM) $(KECCAK_OUT) dpk_keccak_tb $$seed -f dv/unit/keccak/keccak.f \
	    +cases=$(KECCAK_OUT)/cases.hex || exit 1; \
	done
