RM_LIB := rtl/lib/dpk_pkg.sv rtl/lib/dpk_hpc2_and.sv rtl/conv/dpk_conv_pkg.sv \
	rtl/conv/dpk_conv_delay.sv rtl/conv/dpk_conv_adder.sv rtl/conv/dpk_conv_a2b.sv
RM_CHK := dv/chk/dpk_rm_chk.sv dv/chk/dpk_rm_fht_chk.sv dv/chk/dpk_rm_b2a_chk.sv dv/chk/dpk_rm_cmp_chk.sv
RM_SRC := $(RM_LIB) -f rtl/rm/rm.f $(RM_CHK)
RM_OUT := $(BUILD)/rm

UNIT_TESTS += test-rm

.PHONY: test-rm test-rm-model lint-rm elab-rm

test-rm-model: venv
	$(PYTHON) dv/unit/rm/rm_model.py dv/tests/cases/rm_cases.txt $(RM_OUT)/cases

# every case without gaps, then with gaps in the randomness, the enable and both symbol streams;
# each case is aborted once part way before its full run
test-rm: test-rm-model
	$(SIM) $(RM_OUT) tb_rm 1 $(RM_SRC) dv/unit/rm/tb_rm.sv +cases=$(RM_OUT)/cases
	$(SIM) $(RM_OUT) tb_rm 2 $(RM_SRC) dv/unit/rm/tb_rm.sv +cases=$(RM_OUT)/cases \
		+rand_gap=4 +ready_gap=3 +sym_gap=3 +en_gap=16

# the unit stands alone until it is placed in the top level
lint-rm:
	verilator --lint-only -Wall --top-module dpk_rm rtl/lint.vlt $(RM_LIB) -f rtl/rm/rm.f
	slang --quiet --top dpk_rm $(RM_LIB) -f rtl/rm/rm.f

elab-rm:
	mkdir -p $(RM_OUT)
	printf '%s\n' $(RM_LIB) $$(cat rtl/rm/rm.f) > $(RM_OUT)/elab.f
	$(call ELAB_CMD,dpk_rm,$(RM_OUT)/elab.f)
