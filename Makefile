# top-level build; unit tests add themselves through dv/unit/*/unit.mk

SHELL := /bin/bash
.DEFAULT_GOAL := all
BUILD ?= build
SEED ?= 1
VENV ?= $(BUILD)/venv
PYTHON ?= $(VENV)/bin/python
RTL_LIST := rtl/dpk.f
TOP := dpk_top

include tools/tools.mk

UNIT_TESTS :=
TOP_TESTS :=
# true under make -n
DRY_RUN = $(findstring n,$(firstword -$(MAKEFLAGS)))
MUTANT_UNITS := host dma keccak prng conv samp mul rs rm cmp seq

-include dv/unit/*/unit.mk
-include dv/model/model.mk
-include dv/tb/top.mk
-include dv/tb/kg/kg.mk
include dv/formal/formal.mk
include dv/lib/domains.mk
-include dv/tb/vl.mk
-include dv/tb/fault/fault.mk
-include dv/tb/tests/keysafe.mk
-include dv/tb/tests/plan_a.mk
-include dv/tb/tests/plan_b.mk
-include dv/tb/tests/alarm_edges.mk
-include dv/tb/tests/weight_one.mk
include dv/cov/cov.mk
-include dv/mutants/eq.mk
include syn/pnr.mk
include syn/eq.mk
include dv/gate/gate.mk


MUTANT_PHONY = $(addprefix mutant-,$(MUTANT_IDS))
.PHONY: ci all lint lint-verilator lint-slang test elab synth formal mutants venv clean

all: lint test elab

# The stages start together, each as a make of its own that takes its jobs from this make's job
# slots, so the proofs, the simulator tests and the mutants fill the cores while coverage waits for
# its Verilator build. That build's C++ compile runs CI_VL_JOBS jobs of its own beside the slots:
# its several hundred short compiles would otherwise win one slot at a time from the long jobs around them and
# hold back every Verilator run. Coverage and the proofs build in folders of their own, because
# some unit tests write their generated inputs where the Verilator runs of the same units read
# them. Each stage prints when it is done, counted from the start.
JOBS ?= $(shell nproc)
CI_VL_JOBS ?= $(shell n=$(JOBS); echo $$(( n > 4 ? n / 2 : 2 )))
CI_VENV = VENV=$(abspath $(VENV))
CI_STAGE = @$(MAKE) $(CI_VENV) $(2) || { echo "stage $(1): FAIL after $$(( $$(date +%s) - $(CI_START) )) s"; \
  exit 1; }; echo "stage $(1): done $$(( $$(date +%s) - $(CI_START) )) s after the start"

ci: venv
	@start=$$(date +%s); status=0; \
	$(MAKE) -j$(JOBS) CI_START=$$start ci-stages || status=1; \
	echo "ci: $$([ $$status -eq 0 ] && echo PASS || echo FAIL) after $$(( $$(date +%s) - start )) s"; \
	exit $$status

# coverage first, so that the Verilator build starts at once
.PHONY: ci-stages ci-lint ci-test ci-coverage ci-formal ci-mutants
ci-stages: ci-coverage ci-test ci-formal ci-mutants ci-lint
ci-lint:
	$(call CI_STAGE,lint and elab,lint elab)
ci-test:
	$(call CI_STAGE,test,test)
ci-coverage:
	$(call CI_STAGE,coverage,BUILD=$(BUILD)/ci-cov VL_BUILD_JOBS=$(CI_VL_JOBS) coverage)
ci-formal:
	$(call CI_STAGE,formal,BUILD=$(BUILD)/ci-formal formal)
ci-mutants:
	$(call CI_STAGE,mutants,mutants)

formal: formal-mul

venv: $(VENV)/.done
$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/requirements.txt
	touch $@

lint: lint-verilator lint-slang lint-rm

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(RTL_LIST)

lint-slang:
	slang --quiet --top $(TOP) -f $(RTL_LIST)

elab:
	$(call ELAB_CMD,$(TOP),rtl/dpk_syn.f)

synth:
	$(call SYNTH_CMD,$(TOP),rtl/dpk_syn.f,syn/dpk_top.sdc,$(BUILD)/syn)
	STA_TOP=$(TOP) STA_NETLIST=$(BUILD)/syn/$(TOP).v STA_SDC=syn/dpk_top.sdc sta -no_init -no_splash -exit syn/netlist_sta.tcl > $(BUILD)/syn/sta.log && $(call SYNTH_SUMMARY,$(BUILD)/syn)

# the register header's conformant blocks against the PARAM rules, its macros and the test cases
UNIT_TESTS += test-header
.PHONY: test-header
test-header:
	python3 sw/tools/gen_std_params.py --check

# the longest first, so that none of them is left to run alone at the end of the stage; a name
# that is not in either list is passed over
TEST_FIRST := test-kem-reject-hqc5 test-kem-reject test-kem-hiding test-top-mul-reseed-sweeps \
  test-cmp-fault check-domains test-kem-layout test-kem-basic-hqc5w test-kem-basic-hqc5 test-kem-basic
test: $(foreach name,$(TEST_FIRST),$(filter $(name),$(UNIT_TESTS) $(TOP_TESTS))) \
  $(UNIT_TESTS) $(TOP_TESTS)

comma := ,
# one target per row of the drawn units, each after its catching test has passed on the tree itself
# (in make ci, the test stage runs it); the copy's make shares this make's job slots
MUTANT_ROWS := $(shell awk -F'\t' 'NR > 1 && NF >= 9 {print $$1 "," $$2 "," $$9}' dv/mutants/mutants.tsv)
MUTANT_IDS := $(foreach r,$(MUTANT_ROWS),$(if $(filter $(word 2,$(subst $(comma), ,$(r))),$(MUTANT_UNITS)),\
  $(word 1,$(subst $(comma), ,$(r)))))
define MUTANT_template
mutant-$(word 1,$(subst $(comma), ,$(1))): $(if $(CI_START),,$(word 3,$(subst $(comma), ,$(1)))) venv
	$$(if $$(DRY_RUN),: mutant $(word 1,$(subst $(comma), ,$(1))),+$$(PYTHON) dv/mutants/run.py --one $(word 1,$(subst $(comma), ,$(1))))
endef
$(foreach r,$(MUTANT_ROWS),$(eval $(call MUTANT_template,$(r))))

# the rows whose catching tests run longest go first
MUTANT_FIRST_UNITS := mul seq
MUTANT_FIRST := $(foreach r,$(MUTANT_ROWS),$(if $(filter $(word 2,$(subst $(comma), ,$(r))),\
  $(MUTANT_FIRST_UNITS)),$(word 1,$(subst $(comma), ,$(r)))))
mutants: $(addprefix mutant-,$(filter $(MUTANT_IDS),$(MUTANT_FIRST)) $(MUTANT_IDS)) $(MUTANTS_EQ_CI)
	$(PYTHON) dv/mutants/run.py $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)

# every list is complete only once all includes are read
test-known-fail: $(TOP_TESTS_KNOWN_FAIL)
	@echo "known failures: $(or $(strip $(TOP_TESTS_KNOWN_FAIL)),none)"
