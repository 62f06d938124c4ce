KG_BUILD := $(BUILD)/kg
KG_SEED := 1
KG_SOURCES := $(TB_SOURCES)
KG_CHECKED := basic basic-hqc5 basic-hqc5w layout std
KG_PLAIN := back-to-back backpressure reseed bus-err bus-drain abort alarm reset masks
KG_PASSING := $(KG_CHECKED) $(KG_PLAIN)

KG_FAILING :=

TOP_TESTS += $(addprefix test-kg-,$(KG_PASSING))
TOP_TESTS_KNOWN_FAIL += $(addprefix test-kg-,$(KG_FAILING))

.PHONY: test-kg kg-cases $(addprefix test-kg-,$(KG_CHECKED) $(KG_PLAIN) $(KG_FAILING))

test-kg: $(addprefix test-kg-,$(KG_CHECKED) $(KG_PLAIN))

# the tests of stalls, errors and resets run on a second seed as well
KG_SEEDS_backpressure := 1 2
KG_SEEDS_bus-err := 1 2
KG_SEEDS_abort := 1 2
KG_SEEDS_alarm := 1 2
KG_SEEDS_reset := 1 2

$(addprefix test-kg-,$(KG_PLAIN)): test-kg-%:
	for seed in $(or $(KG_SEEDS_$*),$(KG_SEED)); do \
	  $(SIM) $(KG_BUILD)/$* tb_dpk_top $$seed $(KG_SOURCES) +test=kg_$(subst -,_,$*) || exit 1; \
	done

# The key generations of the cycle test include one with the standard's HQC-1 block, so its dump
# gives the recomputation a conformant block. Its KEM jobs are left to the KEM tests, and it runs
# on the second seed to differ from test-kem-cycles.
KG_TEST_std := kem_cycles
KG_SEED_std := 2
KG_CONFORMANT_std := 1

# these jobs are also recomputed outside the simulator by the Python reference
$(addprefix test-kg-,$(KG_CHECKED) $(KG_FAILING)): test-kg-%: venv
	rm -f $(KG_BUILD)/$*/jobs.dump
	status=0; \
	$(SIM) $(KG_BUILD)/$* tb_dpk_top $(or $(KG_SEED_$*),$(KG_SEED)) $(KG_SOURCES) \
	  +test=$(or $(KG_TEST_$*),kg_$(subst -,_,$*)) +dump=$(KG_BUILD)/$*/jobs.dump || status=1; \
	$(PYTHON) dv/tb/kg/kg_check.py --conformant $(or $(KG_CONFORMANT_$*),0) \
	  $(KG_BUILD)/$*/jobs.dump || status=1; \
	exit $$status

kg-cases: venv
	$(PYTHON) dv/tb/kg/kg_cases.py dv/tests/cases

# encapsulation and decapsulation through the real ports, against the model over DPI and, from
# the dump, against the Python recomputation
KEM_CHECKED := basic basic-hqc5 basic-hqc5w reject reject-hqc5 once layout reads hiding
KEM_CHECKED += reject-std reject-hqc5-std
KEM_PLAIN := cycles
KEM_JOBS_basic := 12
KEM_JOBS_basic-hqc5 := 3
KEM_JOBS_basic-hqc5w := 3
KEM_JOBS_reject := 15
KEM_JOBS_reject-hqc5 := 15
KEM_JOBS_once := 6
KEM_JOBS_layout := 12
KEM_JOBS_reads := 3
KEM_JOBS_hiding := 18
KEM_JOBS_reject-std := 15
KEM_JOBS_reject-hqc5-std := 15

KEM_PASSING := basic basic-hqc5 basic-hqc5w reject reject-hqc5 once layout cycles reads hiding

KEM_FAILING :=

TOP_TESTS += $(addprefix test-kem-,$(KEM_PASSING))
TOP_TESTS_KNOWN_FAIL += $(addprefix test-kem-,$(KEM_FAILING))

.PHONY: test-kem $(addprefix test-kem-,$(KEM_CHECKED) $(KEM_PLAIN))

# the long runs are basic-hqc5, basic-hqc5w and reject-hqc5, outside this group
test-kem: $(addprefix test-kem-,basic once layout cycles)

$(addprefix test-kem-,$(KEM_PLAIN)): test-kem-%:
	$(SIM) $(KG_BUILD)/kem-$* tb_dpk_top $(KG_SEED) $(KG_SOURCES) +test=kem_$(subst -,_,$*)

$(addprefix test-kem-,$(KEM_CHECKED)): test-kem-%: venv
	rm -f $(KG_BUILD)/kem-$*/jobs.dump
	status=0; \
	$(SIM) $(KG_BUILD)/kem-$* tb_dpk_top $(KG_SEED) $(KG_SOURCES) +test=kem_$(subst -,_,$*) \
	  +dump=$(KG_BUILD)/kem-$*/jobs.dump || status=1; \
	if [ -f $(KG_BUILD)/kem-$*/jobs.dump ]; then \
	  $(PYTHON) dv/tb/kg/kem_check.py --jobs $(KEM_JOBS_$*) $(KG_BUILD)/kem-$*/jobs.dump || status=1; \
	else echo "FAIL no job dump"; status=1; fi; \
	exit $$status

# one job per run, encapsulation and decapsulation on keys and ciphertexts made by the model, and
# one tampered class per run; these repeat jobs of the runs above, so they stay out of the test list
# and serve the Verilator coverage runs
KEM_SETS := hqc1 hqc1w hqc3 hqc3w hqc5 hqc5w
KEM_OPS := $(foreach op,keygen encaps decaps,$(addprefix $(op)-,$(KEM_SETS)))
KEM_REJECT_CLASSES := 1 2 3 4 5 6

# jobs in the dump: the model's encapsulation goes ahead of the decapsulations, and the twin runs
# only where it differs from the valid ciphertext (salt, v beyond the radius, u message)
KEM_OP_JOBS_keygen := 1
KEM_OP_JOBS_encaps := 1
KEM_OP_JOBS_decaps := 2
KEM_REJECT_JOBS_1 := 3
KEM_REJECT_JOBS_2 := 3
KEM_REJECT_JOBS_3 := 4
KEM_REJECT_JOBS_4 := 3
KEM_REJECT_JOBS_5 := 4
KEM_REJECT_JOBS_6 := 4

.PHONY: test-kem-split $(addprefix test-kem-op-,$(KEM_OPS))
.PHONY: $(addprefix test-kem-reject-class-,$(KEM_REJECT_CLASSES))

test-kem-split: $(addprefix test-kem-op-,$(KEM_OPS)) \
  $(addprefix test-kem-reject-class-,$(KEM_REJECT_CLASSES))

$(addprefix test-kem-op-,$(KEM_OPS)): test-kem-op-%: venv
	rm -f $(KG_BUILD)/kem-op-$*/jobs.dump
	$(SIM) $(KG_BUILD)/kem-op-$* tb_dpk_top $(KG_SEED) $(KG_SOURCES) +test=kem_op \
	  +op=$(word 1,$(subst -, ,$*)) +set=$(word 2,$(subst -, ,$*)) \
	  +dump=$(KG_BUILD)/kem-op-$*/jobs.dump
	$(PYTHON) dv/tb/kg/kem_check.py --jobs $(KEM_OP_JOBS_$(word 1,$(subst -, ,$*))) \
	  $(KG_BUILD)/kem-op-$*/jobs.dump

$(addprefix test-kem-reject-class-,$(KEM_REJECT_CLASSES)): test-kem-reject-class-%: venv
	rm -f $(KG_BUILD)/kem-reject-class-$*/jobs.dump
	$(SIM) $(KG_BUILD)/kem-reject-class-$* tb_dpk_top $(KG_SEED) $(KG_SOURCES) \
	  +test=kem_reject_one +class=$* +dump=$(KG_BUILD)/kem-reject-class-$*/jobs.dump
	$(PYTHON) dv/tb/kg/kem_check.py --jobs $(KEM_REJECT_JOBS_$*) \
	  $(KG_BUILD)/kem-reject-class-$*/jobs.dump

# the address rules of the rejection runs at the standard's blocks, run with the runs above
test-kem-reject: test-kem-reject-std
test-kem-reject-hqc5: test-kem-reject-hqc5-std

# Interoperation with pqcrypto at the standard's blocks. The first run takes the package's key
# pairs and ciphertexts and makes key pairs of the engine, the package then encapsulates to those,
# and the second run decapsulates. Every case file is made afresh in the build folder, because the
# package draws its keys from the system's random source.
INTEROP_BUILD := $(KG_BUILD)/interop
INTEROP_LEVELS := hqc1 hqc3 hqc5
INTEROP_CLASSES := valid tamper_u tamper_v tamper_salt tamper_u_padding
INTEROP_PAIRS_hqc1 := 6
INTEROP_PAIRS_hqc3 := 3
INTEROP_PAIRS_hqc5 := 3
# lanes and hiding cycle through six modes at HQC-1, four lanes without hiding elsewhere
INTEROP_MODES_hqc1 := 6
INTEROP_MODES_hqc3 := 1
INTEROP_MODES_hqc5 := 1

# run name, parameter set, key pairs of each side, modes, ciphertext classes
define INTEROP_FLOW
	rm -rf $(INTEROP_BUILD)/$(1)
	$(PYTHON) dv/tb/kg/interop_cases.py package dv/tests/cases/$(2).hex --pairs $(3) \
	  --engine-pairs $(3) --modes $(4) --classes $(5) --seed $(KG_SEED) \
	  --out $(INTEROP_BUILD)/$(1)/package.txt
	status=0; \
	$(SIM) $(INTEROP_BUILD)/$(1)/first tb_dpk_top $(KG_SEED) $(KG_SOURCES) +test=kem_interop \
	  +interop_cases=$(INTEROP_BUILD)/$(1)/package.txt \
	  +interop_dump=$(INTEROP_BUILD)/$(1)/first.dump || status=1; \
	$(PYTHON) dv/tb/kg/interop_check.py $(INTEROP_BUILD)/$(1)/first.dump \
	  --cases $(INTEROP_BUILD)/$(1)/package.txt --block dv/tests/cases/$(2).hex || status=1; \
	if $(PYTHON) dv/tb/kg/interop_cases.py engine $(INTEROP_BUILD)/$(1)/first.dump \
	    dv/tests/cases/$(2).hex --modes $(4) --out $(INTEROP_BUILD)/$(1)/engine.txt; then \
	  $(SIM) $(INTEROP_BUILD)/$(1)/back tb_dpk_top $(KG_SEED) $(KG_SOURCES) \
	    +test=kem_interop_back +interop_cases=$(INTEROP_BUILD)/$(1)/engine.txt \
	    +interop_dump=$(INTEROP_BUILD)/$(1)/back.dump || status=1; \
	  $(PYTHON) dv/tb/kg/interop_check.py $(INTEROP_BUILD)/$(1)/back.dump \
	    --cases $(INTEROP_BUILD)/$(1)/engine.txt --block dv/tests/cases/$(2).hex || status=1; \
	else status=1; fi; \
	exit $$status
endef

TOP_TESTS += test-hqc-interop-quick

.PHONY: test-hqc-interop test-hqc-interop-quick $(addprefix test-hqc-interop-,$(INTEROP_LEVELS))

test-hqc-interop: $(addprefix test-hqc-interop-,$(INTEROP_LEVELS))

$(addprefix test-hqc-interop-,$(INTEROP_LEVELS)): test-hqc-interop-%: venv
	$(call INTEROP_FLOW,$*,kg_param_$*_std,$(INTEROP_PAIRS_$*),$(INTEROP_MODES_$*),$(INTEROP_CLASSES))

# one key pair each way, the valid ciphertext and the one with a bit set at or above n in u,
# and one known-answer key generation and encapsulation
test-hqc-interop-quick: venv
	$(call INTEROP_FLOW,quick,kg_param_hqc1_std,1,1,valid tamper_u_padding)
