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
MUTANT_UNITS := host dma keccak prng conv samp mul rs rm cmp seq

-include dv/unit/*/unit.mk
-include dv/model/model.mk
-include dv/tb/top.mk
-include dv/tb/kg/kg.mk
include dv/formal/formal.mk
include dv/lib/domains.mk
-include dv/tb/vl.mk
include dv/cov/cov.mk
include syn/pnr.mk
include syn/eq.mk
include dv/gate/gate.mk


.PHONY: ci all lint lint-verilator lint-slang test elab synth formal mutants venv clean

all: lint test elab

# each stage prints its wall time; simulations and proofs run as many at once as there are cores
JOBS ?= $(shell nproc)
CI_STAGE = @start=$$(date +%s); $(2) || { echo "stage $(1): FAIL after $$(( $$(date +%s) - start )) s"; \
  exit 1; }; echo "stage $(1): $$(( $$(date +%s) - start )) s"

ci: venv
	$(call CI_STAGE,lint and elab,$(MAKE) lint elab)
	$(call CI_STAGE,test,$(MAKE) -j$(JOBS) test vl-build)
	$(call CI_STAGE,coverage,$(MAKE) -j$(JOBS) coverage)
	$(call CI_STAGE,formal,$(MAKE) -j$(JOBS) formal)
	$(call CI_STAGE,mutants,MUTANT_JOBS=$(JOBS) $(MAKE) mutants)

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

test: $(UNIT_TESTS) $(TOP_TESTS)

mutants: venv
	$(PYTHON) dv/mutants/run.py $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)

# every list is complete only once all includes are read
test-known-fail: $(TOP_TESTS_KNOWN_FAIL)
	@echo "known failures: $(or $(strip $(TOP_TESTS_KNOWN_FAIL)),none)"
