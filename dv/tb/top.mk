TB_OUT := $(BUILD)/tb
# one build for every top-level test, the reference model always linked in
TB_SOURCES := -f $(RTL_LIST) -f dv/tb/tb.f $(MODEL_DPI_C)

TOP_TESTS += test-top-regs
TOP_TESTS += test-top-desc-err
TOP_TESTS += test-top-param-err
TOP_TESTS += test-top-window
TOP_TESTS += test-top-ring-fault
TOP_TESTS += test-top-bus-err
TOP_TESTS += test-top-abort
TOP_TESTS += test-top-alarm
TOP_TESTS += test-top-rr
TOP_TESTS += test-top-rings
TOP_TESTS += test-top-cpl-full
TOP_TESTS += test-top-reset
TOP_TESTS += test-top-idle
TOP_TESTS += test-top-abort-run
TOP_TESTS += test-top-alarm-run
TOP_TESTS += test-top-entropy
TOP_TESTS += test-top-keygen-equiv
TOP_TESTS += test-top-keygen-hiding
TOP_TESTS += test-top-bus-job
TOP_TESTS += test-top-keygen
TOP_TESTS += test-top-snapshot
TOP_TESTS += test-top-keygen-model
TOP_TESTS += test-top-alarm-record
TOP_TESTS += test-top-alarm-response
TOP_TESTS += test-top-param-layout
TOP_TESTS += test-top-ctx-mix
TOP_TESTS += test-top-ctx-abort-steps
TOP_TESTS += test-top-keyport
TOP_TESTS += test-top-keyport-stop
TOP_TESTS += test-top-power
TOP_TESTS += test-top-reset-ports

TOP_TESTS += test-top-encaps

TOP_TESTS += test-top-power-steps

# a one-word message (k = 8) through key generation, encapsulation and decapsulation
TOP_TESTS += test-top-secret-word

# prints the PRNG steps of an HQC-1 key generation, encapsulation and decapsulation
TOP_TESTS += test-top-decaps-steps

# an abort that lands while the sampler waits with a squeeze word on offer, on the seed that hit it
TOP_TESTS += test-top-ctx-abort-seed8

# an abort and an alarm in each one-cycle state and at the end of the closing sweep of a short job
TOP_TESTS += test-top-abort-offsets

# an abort and an alarm whose multiplier clear lands at each cycle of one chunk's conversions, with
# and without hiding
TOP_TESTS += test-top-mul-abort-offsets

# aborts and alarms of encapsulations while the byte aligner holds a word the sponge has not taken
TOP_TESTS += test-top-align-stop

# known-answer mode: supplied inputs beside ordinary jobs, the lock, the admission checks, and
# aborts and alarms in the supplied reads
TOP_TESTS_KAT := test-top-kat-mix test-top-kat-lock test-top-kat-desc test-top-kat-abort \
  test-top-kat-alarm
TOP_TESTS += $(TOP_TESTS_KAT)

TOP_TESTS_MODEL := test-top-ctx-mix test-top-ctx-abort-steps test-top-keyport test-top-keyport-stop \
  test-top-reset-ports test-top-secret-word test-top-mul-abort-offsets \
  test-top-align-stop $(TOP_TESTS_KAT)
TOP_TESTS_POWER := test-top-power test-top-power-steps test-top-abort-offsets
TOP_TESTS_SEEDED := test-top-ctx-abort-seed8

.PHONY: test-known-fail top-cases $(filter test-top-%,$(TOP_TESTS) $(TOP_TESTS_KNOWN_FAIL))


$(filter-out test-top-keygen test-top-keygen-model test-top-encaps $(TOP_TESTS_MODEL) \
  $(TOP_TESTS_POWER) $(TOP_TESTS_SEEDED),$(filter test-top-%,$(TOP_TESTS) $(TOP_TESTS_KNOWN_FAIL))): test-top-%:
	$(SIM) $(TB_OUT)/$* tb_dpk_top $(SEED) $(TB_SOURCES) +test=top_$(subst -,_,$*)

# the keygen outputs are also recomputed from the dumped entropy with hashlib
test-top-keygen: venv
	$(SIM) $(TB_OUT)/keygen tb_dpk_top $(SEED) $(TB_SOURCES) +test=top_keygen \
	  +dump=$(TB_OUT)/keygen/keygen.dump
	$(PYTHON) dv/tb/check_keygen.py $(TB_OUT)/keygen/keygen.dump

# the same job against the reference model over DPI
test-top-keygen-model:
	$(SIM) $(TB_OUT)/keygen-model tb_dpk_top $(SEED) $(TB_SOURCES) \
	  +test=top_keygen

test-top-encaps:
	$(SIM) $(TB_OUT)/encaps tb_dpk_top $(SEED) $(TB_SOURCES) \
	  +test=top_encaps

# tests that compare every job with the reference model
$(TOP_TESTS_MODEL): test-top-%:
	$(SIM) $(TB_OUT)/$* tb_dpk_top $(SEED) $(TB_SOURCES) \
	  +test=top_$(subst -,_,$*)

test-top-ctx-abort-seed8:
	$(SIM) $(TB_OUT)/ctx-abort-seed8 tb_dpk_top 8 $(TB_SOURCES) \
	  +test=top_ctx_abort_steps

# tests with the power checker on, the step table compared by test-top-power-steps and
# test-top-abort-offsets
test-top-power:
	$(SIM) $(TB_OUT)/power tb_dpk_top $(SEED) $(TB_SOURCES) +power_check +test=top_power

test-top-power-steps:
	$(SIM) $(TB_OUT)/power-steps tb_dpk_top $(SEED) $(TB_SOURCES) +power_check +power_steps \
	  +test=top_power_steps

# the step table also holds while aborts and alarms cut jobs short
test-top-abort-offsets:
	$(SIM) $(TB_OUT)/abort-offsets tb_dpk_top $(SEED) $(TB_SOURCES) +power_check +power_steps \
	  +test=top_abort_offsets

top-cases: venv
	$(PYTHON) dv/tb/gen_cases.py dv/tests/cases

# multiplier at the top level, every job checked against the reference model over DPI and
# recomputed outside the simulator with hashlib
MUL_TOP_TESTS := test-top-mul-lanes test-top-mul-lanes-hiding test-top-mul-latency-noreseed
MUL_TOP_TESTS += test-top-mul-stall test-top-mul-stall-hiding test-top-mul-param test-top-mul-sweep

# latency at the reset RESEED_LIMIT, which lies above every four-lane bound
MUL_TOP_TESTS += test-top-mul-latency

# reseeds around the sweeps of key generation and encapsulation at the reset RESEED_LIMIT
MUL_TOP_TESTS += test-top-mul-reseed-sweeps
TOP_TESTS += $(MUL_TOP_TESTS)

MUL_TOP_TESTS_KNOWN_FAIL :=

MUL_TOP_TESTS += test-top-mul-sweep-hqc5w
TOP_TESTS_KNOWN_FAIL += $(MUL_TOP_TESTS_KNOWN_FAIL)

.PHONY: $(MUL_TOP_TESTS) $(MUL_TOP_TESTS_KNOWN_FAIL)

$(MUL_TOP_TESTS) $(MUL_TOP_TESTS_KNOWN_FAIL): test-top-mul-%: venv
	rm -f $(TB_OUT)/mul-$*/jobs.dump
	status=0; \
	$(SIM) $(TB_OUT)/mul-$* tb_dpk_top $(SEED) $(TB_SOURCES) \
	  +test=top_mul_$(subst -,_,$*) +dump=$(TB_OUT)/mul-$*/jobs.dump || status=1; \
	$(PYTHON) dv/tb/kg/kg_check.py $(TB_OUT)/mul-$*/jobs.dump || status=1; \
	exit $$status
