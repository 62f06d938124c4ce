# directed tests of the two compare passes, the key select and the key delivery of decapsulation
KEYSAFE_TESTS := test-top-key-zero test-top-key-clear test-top-cmp-stop test-top-key-status
TOP_TESTS += $(KEYSAFE_TESTS)

.PHONY: $(KEYSAFE_TESTS)

# every job against the reference model over DPI
$(KEYSAFE_TESTS): test-top-%:
	$(SIM) $(TB_OUT)/$* tb_dpk_top $(SEED) $(TB_SOURCES) +test=top_$(subst -,_,$*)

# the same runs in Verilator for coverage, longest first, each passing on at least its count of
# checked records
KEYSAFE_RECORDS_cmp-stop := 41
KEYSAFE_RECORDS_key-zero := 6
KEYSAFE_RECORDS_key-clear := 4
KEYSAFE_RECORDS_key-status := 1
VL_KEYSAFE := $(addprefix vl-test-top-,key-zero cmp-stop key-status key-clear)
# the key status cases break what the bound checkers check, as the fault campaigns do
KEYSAFE_ARGS_key-status = $(FAULT_VL_ARGS)
VL_TOP_TESTS += $(VL_KEYSAFE)

.PHONY: $(VL_KEYSAFE)

vl-test: $(VL_KEYSAFE)

$(VL_KEYSAFE): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,$(KEYSAFE_RECORDS_$*)) +test=top_$(subst -,_,$*) $(KEYSAFE_ARGS_$*)
