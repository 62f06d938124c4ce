# team tool commands; the rest of the build names steps, not tools

SIM := tools/sim.sh
MACRO_MODELS := $(shell cat rtl/lib/macro/macro.f)
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) -f $(2)
