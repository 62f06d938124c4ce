# entropy stalls and short reseed limits in key generation, and key generations queued on every
# context
PLAN_B_TESTS := test-top-entropy-stall test-top-reseed-stall test-top-keygen-contexts
TOP_TESTS += $(PLAN_B_TESTS)

.PHONY: $(PLAN_B_TESTS)

# every job against the reference model over DPI
$(PLAN_B_TESTS): test-top-%:
	$(SIM) $(TB_OUT)/$* tb_dpk_top $(SEED) $(TB_SOURCES) +test=top_$(subst -,_,$*)

# the same runs in Verilator for coverage, longest first, each passing on at least its count of
# checked records
PLAN_B_RECORDS_keygen-contexts := 48
PLAN_B_RECORDS_reseed-stall := 7
PLAN_B_RECORDS_entropy-stall := 3
VL_PLAN_B := $(addprefix vl-test-top-,keygen-contexts reseed-stall entropy-stall)
VL_TOP_TESTS += $(VL_PLAN_B)

.PHONY: $(VL_PLAN_B)

vl-test: $(VL_PLAN_B)

$(VL_PLAN_B): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,$(PLAN_B_RECORDS_$*)) +test=top_$(subst -,_,$*)
