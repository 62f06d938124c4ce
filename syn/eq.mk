# equivalence, outside CI: the synthesized netlist against the RTL, guided by the stages of the same
# synthesis run, then the routed netlist against the synthesized one, register for register
EQ_OUT := $(BUILD)/eq
EQ_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS := $(addprefix $(EQ_LIB_DIR)/,asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  fakeram_256x64.lib fakeram_512x8.lib fakeregfile_64x64.lib)
EQ_CLOCKS := clk_i
EQ_WALL_S ?= 5400
EQ_THREADS ?= 4
EQ_SYNTH := $(BUILD)/syn
EQ_ROUTED := $(PNR_OUT)/results/asap7/$(TOP)/base

.PHONY: eq eq-synth eq-route

eq: eq-synth eq-route

eq-synth:
	@test -f $(EQ_SYNTH)/$(TOP).v && test -d $(EQ_SYNTH)/stages \
	  || { echo "FAIL eq: no synthesized netlist with its stages in $(EQ_SYNTH), run make synth"; exit 1; }
	@newer=$$(find rtl -type f -newer $(EQ_SYNTH)/$(TOP).v | head -n 1); \
	if [ -n "$$newer" ]; then echo "FAIL eq: $$newer is newer than the netlist, run make synth"; exit 1; fi
	mkdir -p $(EQ_OUT)/ref
	$(call EQ_REF_CMD,$(TOP),$(EQ_OUT)/ref/$(TOP).v,rtl/dpk_syn.f)
	$(call EQ_CMD,$(EQ_OUT)/synth,rtl-synth,$(TOP),$(EQ_OUT)/ref/$(TOP).v,$(TOP),$(EQ_SYNTH)/$(TOP).v,rtl,$(EQ_SYNTH)/stages)

# the layout must come from this netlist
eq-route:
	@test -f $(EQ_ROUTED)/6_final.v || { echo "FAIL eq: no routed netlist $(EQ_ROUTED)/6_final.v"; exit 1; }
	@cmp -s $(EQ_ROUTED)/1_2_yosys.v $(EQ_SYNTH)/$(TOP).v \
	  || { echo "FAIL eq: the layout was not made from $(EQ_SYNTH)/$(TOP).v"; exit 1; }
	$(call EQ_CMD,$(EQ_OUT)/route,synth-route,$(TOP),$(EQ_SYNTH)/$(TOP).v,$(TOP),$(EQ_ROUTED)/6_final.v,netlist)
