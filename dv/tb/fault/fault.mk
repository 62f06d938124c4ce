# Top-level fault campaigns, in Verilator on the shared build, which runs a decapsulation faster
# than the simulator does. A fault is meant to break what the bound checkers check, so their error
# messages do not stop a run; the campaign judges the outputs of each job itself.
FAULT_VL_ARGS := +verilator+error+limit+100000000
FAULT_HQC5_FAULTS := 72
FAULT_PLACES := dv/tb/fault/top_fault_places.svh

# in CI through the coverage runs, which also gives the names below their own meaning
VL_FAULT := fault-sample skip-sample fault-keysel
VL_TOP_TESTS += $(addprefix vl-test-top-,$(VL_FAULT))

# the place list against a fresh enumeration of dpk_cmp's flops
UNIT_TESTS += test-fault-places

.PHONY: test-top-fault test-top-fault-sample test-top-skip test-top-skip-sample \
  test-top-fault-keysel test-fault-places fault-places $(addprefix vl-test-top-,$(VL_FAULT))

vl-test: $(addprefix vl-test-top-,$(VL_FAULT))

test-top-fault-sample: vl-test-top-fault-sample
test-top-skip-sample: vl-test-top-skip-sample
test-top-fault-keysel: vl-test-top-fault-keysel

# the fault-free job of each run is checked by the scoreboard, so each passes on one record
$(addprefix vl-test-top-,$(VL_FAULT)): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,1) +test=top_$(subst -,_,$*) $(FAULT_VL_ARGS)

# outside CI: the full campaign at HQC-1 with a fault-free job of every class, a smaller one at
# HQC-5, and every step skipped once at HQC-1
test-top-fault: $(VL_BIN)
	$(call VL_RUN,fault-hqc1,7) +test=top_fault +set=hqc1 $(FAULT_VL_ARGS)
	$(call VL_RUN,fault-hqc5,7) +test=top_fault +set=hqc5 +faults=$(FAULT_HQC5_FAULTS) \
	  $(FAULT_VL_ARGS)

test-top-skip: $(VL_BIN)
	$(call VL_RUN,skip-hqc1,1) +test=top_skip +set=hqc1 $(FAULT_VL_ARGS)

test-fault-places:
	python3 dv/tb/fault/gen_places.py --check

fault-places:
	python3 dv/tb/fault/gen_places.py
