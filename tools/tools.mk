# team tool commands; the rest of the build names steps, not tools

SIM := tools/sim.sh
MACRO_MODELS := $(shell cat rtl/lib/macro/macro.f)
# the clock gate cell is a black box, so its latch is the only one the latch check lets pass
CLOCK_GATE_CELL := ICGx2_ASAP7_75t_R
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches --blackbox $(CLOCK_GATE_CELL) \
  $(addprefix --ours ,$(MACRO_MODELS)) -f $(2)

# synthesis at the slow corner; reports and netlist in $(4), old ones removed first
SYNTH_THREADS ?= 2
SYNTH_CMD = (set -o pipefail && rm -rf $(4) && mkdir -p $(4) && gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) 2>&1 | tee $(4)/synth.log)

# summary of the synthesis and netlist timing reports; fails on a missing or unparsed report
SYNTH_SUMMARY = python3 tools/timing_summary.py $(1)

# layout of the synthesized netlist under the stock flow, the router standing in for openroad
# four cores: the machine is shared
PNR_CORES ?= 4
PNR_CMD = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(1)) \
  NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(shell command -v laypnr) PNR_NETLIST=$(abspath $(2)) PNR_REPO=$(CURDIR)

# netlist simulation from unknown values, with a wall-clock limit in seconds
GATE_SIM := tools/gate_sim.sh

# equivalence: the reference of the RTL, and one check of a golden against a candidate
# (folder, name, golden top, golden, candidate top, candidate, rtl or netlist, hints)
EQ_REF_CMD = gatesyn ref --top $(1) $(addprefix --lib ,$(EQ_LIBS)) -o $(2) --findings $(2).findings -f $(3) > $(2).log 2>&1 \
  || (tail -n 20 $(2).log; echo "FAIL eq: no reference of $(1)"; exit 1)
EQ_CMD = EQ_LIBS="$(EQ_LIBS)" EQ_CLOCKS="$(EQ_CLOCKS)" EQ_WALL_S=$(EQ_WALL_S) EQ_KIND=$(7) EQ_THREADS=$(EQ_THREADS) \
  tools/eq.sh $(1) $(2) $(3) $(4) $(5) $(6) $(8)
