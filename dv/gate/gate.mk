# gate-level runs of the synthesized netlist, outside CI
GATE_OUT := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/syn/$(TOP).v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
# the kit's cells define the clock gate cell, so only the RAM models come from the project
GATE_MACROS := $(filter-out %/ICGx2_ASAP7_75t_R.sv,$(MACRO_MODELS))
GATE_SOURCES := rtl/lib/dpk_pkg.sv $(GATE_MACROS) $(GATE_CELLS) $(GATE_NETLIST)
GATE_XSTART_LIMIT ?= 900
GATE_TEST_LIMIT ?= 10800

.PHONY: gate-xstart gate-test gate-netlist-check

# a netlist older than any RTL file was built from other sources
gate-netlist-check:
	@test -n "$(FLOW_HOME)" && test -f $(GATE_CELL_DIR)/empty.v || { echo "FAIL gate: no asap7 cell models"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "FAIL gate: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@newer=$$(find rtl -type f -newer $(GATE_NETLIST) | head -n 1); \
	if [ -n "$$newer" ]; then echo "FAIL gate: $$newer is newer than $(GATE_NETLIST), run make synth"; exit 1; fi

# the netlist from unknown values: every control output known in reset and after it
gate-xstart: gate-netlist-check
	$(GATE_SIM) $(GATE_OUT)/xstart tb_dpk_xstart $(SEED) $(GATE_XSTART_LIMIT) $(GATE_SOURCES) \
	  dv/gate/tb_dpk_xstart.sv

# Keygen, encapsulation and decapsulation at HQC-1 through the ports, against the reference model
# and the recomputation from the dump. The checkers and cover points are not bound and the
# testbench reads no internal signal, so the zero check of the RAMs and the idle check of the unit
# enables are left out.
GATE_TEST_OUT := $(GATE_OUT)/kem-basic
gate-test: gate-netlist-check venv
	mkdir -p $(GATE_TEST_OUT)
	grep -v -e 'dv/chk/chk.f' -e 'dv/cov/cov.f' dv/tb/tb.f > $(GATE_TEST_OUT)/tb.f
	rm -f $(GATE_TEST_OUT)/jobs.dump
	status=0; \
	$(GATE_SIM) $(GATE_TEST_OUT) tb_dpk_top $(SEED) $(GATE_TEST_LIMIT) $(GATE_SOURCES) \
	  -f $(GATE_TEST_OUT)/tb.f $(MODEL_DPI_C) +define+DPK_MODEL +define+DPK_NETLIST \
	  +test=kem_basic +first_set +dump=$(GATE_TEST_OUT)/jobs.dump || status=1; \
	if [ -f $(GATE_TEST_OUT)/jobs.dump ]; then \
	  $(PYTHON) dv/tb/kg/kem_check.py --jobs 3 $(GATE_TEST_OUT)/jobs.dump || status=1; \
	else echo "FAIL gate-test: no job dump"; status=1; fi; \
	exit $$status
