# team tool commands; the rest of the build names steps, not tools

SIM := tools/sim.sh
MACRO_MODELS := $(shell cat rtl/lib/macro/macro.f)
# the integrated clock gate cell is a latch by nature; it stays a black box and every other latch
# is still refused
CLOCK_GATE_CELL := ICGx2_ASAP7_75t_R
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches --blackbox $(CLOCK_GATE_CELL) \
  $(addprefix --ours ,$(MACRO_MODELS)) -f $(2)

# synthesis at the slow corner; reports and netlist in $(4), old ones removed first
SYNTH_THREADS ?= 2
SYNTH_CMD = (set -o pipefail && rm -rf $(4) && mkdir -p $(4) && gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) 2>&1 | tee $(4)/synth.log)

# summary of the synthesis and netlist timing reports; fails on a missing or unparsed report
SYNTH_SUMMARY = python3 tools/timing_summary.py $(1)
