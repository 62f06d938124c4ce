SAMP_SRC := rtl/lib/dpk_pkg.sv rtl/lib/dpk_hpc1_and.sv rtl/lib/dpk_hpc2_and.sv \
	-f rtl/conv/conv.f -f rtl/samp/samp.f dv/chk/dpk_p2_chk.sv dv/chk/dpk_conv_chk.sv \
	dv/chk/dpk_samp_chk.sv
SAMP_OUT := $(BUILD)/samp

UNIT_TESTS += test-samp

.PHONY: test-samp

# both samplers' modes against the model, with stream gaps and randomness stalls
test-samp: venv
	$(PYTHON) dv/unit/samp/samp_model.py dv/tests/cases/samp_cases.txt $(SAMP_OUT)/cases
	$(SIM) $(SAMP_OUT) tb_samp 1 $(SAMP_SRC) dv/unit/samp/tb_samp.sv +cases=$(SAMP_OUT)/cases
	$(SIM) $(SAMP_OUT) tb_samp 2 $(SAMP_SRC) dv/unit/samp/tb_samp.sv +cases=$(SAMP_OUT)/cases +rand_gap=3
