# SampleFixedWeightVect$ at omega = 1: key generation on every lane count with and without hiding,
# and encapsulation and decapsulation of valid and tampered ciphertexts
WEIGHT_ONE_TESTS := test-top-weight-one-keygen test-top-weight-one-kem
TOP_TESTS += $(WEIGHT_ONE_TESTS)

# jobs in the dump, the model's encapsulation of the KEM test included
WEIGHT_ONE_JOBS_keygen := 6
WEIGHT_ONE_JOBS_kem := 11

.PHONY: $(WEIGHT_ONE_TESTS)

# every job against the reference model over DPI and, from the dump, the Python recomputation
$(WEIGHT_ONE_TESTS): test-top-weight-one-%: venv
	rm -f $(TB_OUT)/weight-one-$*/jobs.dump
	status=0; \
	$(SIM) $(TB_OUT)/weight-one-$* tb_dpk_top $(SEED) $(TB_SOURCES) +test=top_weight_one_$* \
	  +dump=$(TB_OUT)/weight-one-$*/jobs.dump || status=1; \
	if [ -f $(TB_OUT)/weight-one-$*/jobs.dump ]; then \
	  $(PYTHON) dv/tb/kg/kem_check.py --jobs $(WEIGHT_ONE_JOBS_$*) \
	    $(TB_OUT)/weight-one-$*/jobs.dump || status=1; \
	else echo "FAIL no job dump"; status=1; fi; \
	exit $$status

# the same runs in Verilator, each passing on at least its count of checked records
WEIGHT_ONE_RECORDS_keygen := 6
WEIGHT_ONE_RECORDS_kem := 10
VL_WEIGHT_ONE := $(addprefix vl-test-top-weight-one-,kem keygen)
VL_TOP_TESTS += $(VL_WEIGHT_ONE)

.PHONY: $(VL_WEIGHT_ONE)

vl-test: $(VL_WEIGHT_ONE)

$(VL_WEIGHT_ONE): vl-test-top-weight-one-%: $(VL_BIN) venv
	rm -f $(VL_OUT)/weight-one-$*/jobs.dump
	$(call VL_RUN,weight-one-$*,$(WEIGHT_ONE_RECORDS_$*)) +test=top_weight_one_$* \
	  +dump=$(VL_OUT)/weight-one-$*/jobs.dump
	$(PYTHON) dv/tb/kg/kem_check.py --jobs $(WEIGHT_ONE_JOBS_$*) $(VL_OUT)/weight-one-$*/jobs.dump
