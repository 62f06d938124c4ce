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
MUTANT_UNITS :=

-include dv/unit/*/unit.mk
-include dv/tb/top.mk

.PHONY: all lint lint-verilator lint-slang test elab mutants venv clean

all: lint test elab

venv: $(VENV)/.done
$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/requirements.txt
	touch $@

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_LIST)

lint-slang:
	slang --quiet --top $(TOP) -f $(RTL_LIST)

elab:
	$(call ELAB_CMD,$(TOP),$(RTL_LIST))

test: $(UNIT_TESTS) $(TOP_TESTS)

mutants:
	dv/mutants/run.sh $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)
