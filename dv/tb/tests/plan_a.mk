# register collisions, the order of the admission checks, entropy runs and doorbell races
PLAN_A_TESTS := test-top-regs-collide test-top-check-order test-top-entropy-err \
  test-top-doorbell-race
TOP_TESTS += $(PLAN_A_TESTS)

.PHONY: $(PLAN_A_TESTS)

# records checked against the specification, jobs that run to their end against the model
$(PLAN_A_TESTS): test-top-%:
	$(SIM) $(TB_OUT)/$* tb_dpk_top $(SEED) $(TB_SOURCES) +test=top_$(subst -,_,$*)

# the same runs in Verilator for coverage, longest first, each passing on at least its count of
# checked records
PLAN_A_RECORDS_entropy-err := 23
PLAN_A_RECORDS_doorbell-race := 194
PLAN_A_RECORDS_check-order := 93
PLAN_A_RECORDS_regs-collide := 55
VL_PLAN_A := $(addprefix vl-test-top-,entropy-err doorbell-race check-order regs-collide)
VL_TOP_TESTS += $(VL_PLAN_A)

.PHONY: $(VL_PLAN_A)

vl-test: $(VL_PLAN_A)

$(VL_PLAN_A): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,$(PLAN_A_RECORDS_$*)) +test=top_$(subst -,_,$*)
