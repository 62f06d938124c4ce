# team tool commands; the rest of the build names steps, not tools

SIM := tools/sim.sh
ELAB_TOOL := gatesyn
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)
SYNTH_CMD = gatesyn --top $(1) --lib $(2) --sdc $(3) --same-polarity -o $(4) -f $(5)
