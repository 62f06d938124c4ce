CONV_LIB := rtl/lib/dpk_pkg.sv rtl/lib/dpk_hpc1_and.sv rtl/lib/dpk_hpc2_and.sv
CONV_SRC := $(CONV_LIB) -f rtl/conv/conv.f dv/chk/dpk_p2_chk.sv dv/chk/dpk_conv_chk.sv
CONV_OUT := $(BUILD)/conv

UNIT_TESTS += test-conv

.PHONY: test-conv test-conv-submodn test-conv-paths

test-conv: test-conv-submodn test-conv-paths

# every input sharing, every s_A^(1) and every randomness value of a 4-bit instance, at odd and even n,
# then the full width with requests 33 unstalled cycles apart and at random spacings
test-conv-submodn:
	$(SIM) $(CONV_OUT) tb_conv_submodn 1 $(CONV_SRC) dv/unit/conv/tb_conv_submodn.sv +n=5
	$(SIM) $(CONV_OUT) tb_conv_submodn 2 $(CONV_SRC) dv/unit/conv/tb_conv_submodn.sv +n=6
	$(SIM) $(CONV_OUT) tb_conv_submodn 3 $(CONV_SRC) dv/unit/conv/tb_conv_submodn.sv +spacing +n=17669
	$(SIM) $(CONV_OUT) tb_conv_submodn 4 $(CONV_SRC) dv/unit/conv/tb_conv_submodn.sv +spacing +n=57637

# full-width conversions and the sampler's reduction with random sharings and stalls
test-conv-paths:
	$(SIM) $(CONV_OUT) tb_conv 1 $(CONV_SRC) dv/unit/conv/tb_conv.sv +n=17669
	$(SIM) $(CONV_OUT) tb_conv 2 $(CONV_SRC) dv/unit/conv/tb_conv.sv +n=57637
	$(SIM) $(CONV_OUT) tb_conv 3 $(CONV_SRC) dv/unit/conv/tb_conv.sv +n=67
