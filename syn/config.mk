# layout of the synthesized netlist under the stock flow for asap7
export PLATFORM = asap7
export DESIGN_NAME = dpk_top
export DESIGN_NICKNAME = dpk_top

# the netlist and the constraints come from the synthesis step of this repository
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_REPO)/syn/dpk_top.sdc

# ram macros behind the ram wrappers
PNR_MACROS = fakeram_256x64 fakeram_512x8 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# worst and best corners, each with the macros' timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
# The platform's default halo. At 2 um the router left nets unrouted between the register file macros.
export MACRO_PLACE_HALO = 10 10

# recovery and removal are timed once placement has buffered the reset
export PRE_CTS_TCL = $(PNR_REPO)/syn/reset_timing.tcl
