KG_BUILD := $(BUILD)/kg
KG_SEED := 1
KG_MODEL := dv/model/dpk_model_code.c dv/model/dpk_model_dpi.c dv/model/dpk_model_job.c \
	dv/model/dpk_model_keccak.c dv/model/dpk_model_ring.c dv/model/dpk_model_samp.c
KG_SOURCES := -f $(RTL_LIST) -f dv/tb/kg/kg.f $(KG_MODEL) +define+DPK_MODEL
KG_PASSING :=
KG_FAILING := basic basic-hqc5 back-to-back backpressure reseed bus-err abort alarm reset

TOP_TESTS += $(addprefix test-kg-,$(KG_PASSING))
TOP_TESTS_KNOWN_FAIL += $(addprefix test-kg-,$(KG_FAILING))

.PHONY: test-kg kg-cases $(addprefix test-kg-,$(KG_PASSING) $(KG_FAILING))

test-kg: $(addprefix test-kg-,$(KG_PASSING) $(KG_FAILING))

$(addprefix test-kg-,$(KG_PASSING) $(KG_FAILING)): test-kg-%:
	$(SIM) $(KG_BUILD)/$* tb_dpk_kg $(KG_SEED) $(KG_SOURCES) +test=kg_$(subst -,_,$*)

kg-cases: venv
	$(PYTHON) dv/tb/kg/kg_cases.py dv/tests/cases
