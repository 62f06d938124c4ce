SAMP_SRC := rtl/lib/dpk_pkg.sv rtl/lib/dpk_hpc1_and.sv rtl/lib/dpk_hpc2_and.sv \
	-f rtl/conv/conv.f -f rtl/samp/samp.f dv/chk/dpk_p2_chk.sv dv/chk/dpk_conv_chk.sv \
	dv/chk/dpk_samp_chk.sv
SAMP_OUT := $(BUILD)/samp

UNIT_TESTS += test-samp

.PHONY: test-samp

# every mode against the model, with stream gaps and randomness stalls, then again with random
# low cycles of the unit enable; the word mode cases run twice more without stalls, once with
# the stream paced like the keccak unit, to compare cycle counts across data
test-samp: venv
	$(PYTHON) dv/unit/samp/samp_model.py dv/tests/cases/samp_cases.txt $(SAMP_OUT)/cases
	$(PYTHON) dv/unit/samp/samp_model.py dv/tests/cases/samp_word_cases.txt $(SAMP_OUT)/word_cases
	$(SIM) $(SAMP_OUT) tb_samp 1 $(SAMP_SRC) dv/unit/samp/tb_samp.sv +cases=$(SAMP_OUT)/cases
	$(SIM) $(SAMP_OUT) tb_samp 2 $(SAMP_SRC) dv/unit/samp/tb_samp.sv +cases=$(SAMP_OUT)/cases +rand_gap=3
	$(SIM) $(SAMP_OUT) tb_samp 3 $(SAMP_SRC) dv/unit/samp/tb_samp.sv +cases=$(SAMP_OUT)/word_cases +rand_gap=3
	$(SIM) $(SAMP_OUT) tb_samp 4 $(SAMP_SRC) dv/unit/samp/tb_samp.sv +cases=$(SAMP_OUT)/word_cases +no_gaps
	$(SIM) $(SAMP_OUT) tb_samp 5 $(SAMP_SRC) dv/unit/samp/tb_samp.sv +cases=$(SAMP_OUT)/word_cases +keccak_pace
	$(SIM) $(SAMP_OUT) tb_samp 6 $(SAMP_SRC) dv/unit/samp/tb_samp.sv +cases=$(SAMP_OUT)/word_cases +rand_gap=3 +en_gap
	$(SIM) $(SAMP_OUT) tb_samp 7 $(SAMP_SRC) dv/unit/samp/tb_samp.sv +cases=$(SAMP_OUT)/cases +rand_gap=3 +en_gap
