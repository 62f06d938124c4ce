PRNG_BUILD := $(BUILD)/prng
PRNG_SOURCES := rtl/lib/dpk_pkg.sv rtl/lib/dpk_clk_gate.sv rtl/lib/macro/ICGx2_ASAP7_75t_R.sv \
	-f rtl/prng/prng.f dv/chk/dpk_handshake_chk.sv \
	dv/chk/dpk_prng_chk.sv dv/chk/dpk_prng_gate_chk.sv dv/unit/prng/dpk_prng_bind.sv dv/unit/prng/dpk_prng_tb.sv

UNIT_TESTS += test-prng

.PHONY: test-prng
test-prng: venv
	mkdir -p $(PRNG_BUILD)
	$(PYTHON) dv/unit/prng/keccak_p400.py --out $(PRNG_BUILD)/vectors --sets 4 --steps 12 --seed $(SEED)
	$(SIM) $(PRNG_BUILD)/sim dpk_prng_tb $(SEED) $(PRNG_SOURCES) +vectors=$(PRNG_BUILD)/vectors
