CMP_SRC := -f dv/unit/cmp/rtl.f dv/chk/dpk_hpc3_chk.sv dv/chk/dpk_cmp_chk.sv
CMP_OUT := $(BUILD)/cmp

UNIT_TESTS += test-cmp

.PHONY: test-cmp lint-cmp elab-cmp

# matching and tampered compares, both select outcomes, the key port with aborts and a reset;
# the second run adds gaps on every stream, the randomness, the consumers and the enable
test-cmp:
	$(SIM) $(CMP_OUT) tb_cmp 1 $(CMP_SRC) dv/unit/cmp/tb_cmp.sv
	$(SIM) $(CMP_OUT) tb_cmp 2 $(CMP_SRC) dv/unit/cmp/tb_cmp.sv +gaps=1

lint-cmp:
	verilator --lint-only -Wall --top-module dpk_cmp dv/unit/cmp/lint.vlt -f dv/unit/cmp/rtl.f
	slang --quiet --top dpk_cmp -f dv/unit/cmp/rtl.f

elab-cmp:
	$(call ELAB_CMD,dpk_cmp,dv/unit/cmp/rtl.f)
