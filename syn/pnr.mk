# layout, outside CI: synthesis, then place and route under the stock flow, then the report check
PNR_OUT := $(BUILD)/pnr
PNR_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_MACRO_LIBS := $(addprefix $(PNR_LIB_DIR)/,fakeram_256x64.lib fakeram_512x8.lib fakeregfile_64x64.lib)
# the platform's RVT files of each corner, as the flow reads them
PNR_CELL_LIBS = $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,AO_RVT_$(1)_nldm_211120.lib.gz \
  INVBUF_RVT_$(1)_nldm_220122.lib.gz OA_RVT_$(1)_nldm_211120.lib.gz SIMPLE_RVT_$(1)_nldm_211120.lib.gz \
  SEQ_RVT_$(1)_nldm_220123.lib)
PNR_WC_LIBS := $(call PNR_CELL_LIBS,SS) $(PNR_MACRO_LIBS)
PNR_BC_LIBS := $(call PNR_CELL_LIBS,FF) $(PNR_MACRO_LIBS)

.PHONY: pnr pnr-layout pnr-report

pnr: synth
	$(MAKE) pnr-layout pnr-report

# the whole run has a time limit, and its wall time goes to the report
PNR_LIMIT_S ?= 18000

pnr-layout:
	rm -rf $(PNR_OUT) && mkdir -p $(PNR_OUT)
	start=$$(date +%s); \
	timeout --kill-after=60 $(PNR_LIMIT_S) $(call PNR_CMD,$(PNR_OUT),$(BUILD)/syn/$(TOP).v) > $(PNR_OUT)/flow.log 2>&1; \
	status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(PNR_OUT)/elapsed.txt; \
	if [ $$status -ne 0 ]; then tail -n 40 $(PNR_OUT)/flow.log; echo "FAIL pnr: the flow stopped (exit $$status)"; exit 1; fi

pnr-report:
	PNR_TOP=$(TOP) PNR_RESULTS=$(PNR_OUT)/results/asap7/$(TOP)/base PNR_WC_LIBS="$(PNR_WC_LIBS)" \
	  PNR_BC_LIBS="$(PNR_BC_LIBS)" sta -no_init -no_splash -exit syn/pnr_sta.tcl > $(PNR_OUT)/sta.log 2>&1 \
	  || { tail -n 20 $(PNR_OUT)/sta.log; echo "FAIL pnr: static timing did not run"; exit 1; }
	python3 syn/pnr_report.py $(PNR_OUT) $(PNR_OUT)/sta.log

# the routed netlist's hold at the fast corner with its library files alone, once per layout
.PHONY: pnr-bc-hold
pnr-bc-hold:
	@test -f $(PNR_OUT)/results/asap7/$(TOP)/base/6_final.v || { echo "FAIL pnr-bc-hold: no routed netlist, run make pnr"; exit 1; }
	PNR_TOP=$(TOP) PNR_RESULTS=$(PNR_OUT)/results/asap7/$(TOP)/base PNR_BC_LIBS="$(PNR_BC_LIBS)" \
	  sta -no_init -no_splash -exit syn/pnr_bc_hold.tcl > $(PNR_OUT)/sta_bc_hold.log 2>&1 \
	  || { tail -n 20 $(PNR_OUT)/sta_bc_hold.log; echo "FAIL pnr-bc-hold: static timing did not run"; exit 1; }
	@awk '/^corner BC alone min/ {on = 1; next} on && NF == 0 && n > 0 {on = 0} \
	  on && $$1 != "Group" && $$1 !~ /^-+$$/ && NF == 2 && $$2 ~ /^-?[0-9.]+$$/ { \
	    if (n == 0 || $$2 < worst) worst = $$2; n++ } \
	  END {if (n == 0) exit 1; printf "BC hold with the fast files alone: worst slack %.1f ps\n", worst}' \
	  $(PNR_OUT)/sta_bc_hold.log || { echo "FAIL pnr-bc-hold: no slack in the report"; exit 1; }
