RM_LIB := rtl/lib/dpk_pkg.sv rtl/lib/dpk_hpc2_and.sv rtl/conv/dpk_conv_pkg.sv \
	rtl/conv/dpk_conv_delay.sv rtl/conv/dpk_conv_adder.sv rtl/conv/dpk_conv_a2b.sv
RM_CHK := rtl/prng/dpk_prng_pkg.sv dv/chk/dpk_rm_chk.sv dv/chk/dpk_rm_fht_chk.sv dv/chk/dpk_rm_b2a_chk.sv dv/chk/dpk_rm_cmp_chk.sv
RM_SRC := $(RM_LIB) -f rtl/rm/rm.f $(RM_CHK)
RM_OUT := $(BUILD)/rm

UNIT_TESTS += test-rm

.PHONY: test-rm test-rm-model lint-rm elab-rm cover-rm check-rm-domains

test-rm-model: venv
	$(PYTHON) dv/unit/rm/rm_model.py dv/tests/cases/rm_cases.txt $(RM_OUT)/cases

# every case without gaps, then with gaps in the randomness, the enable and both symbol streams;
# each case is aborted once part way before its full run
test-rm: test-rm-model check-rm-domains
	$(SIM) $(RM_OUT) tb_rm 1 $(RM_SRC) dv/unit/rm/tb_rm.sv +cases=$(RM_OUT)/cases
	$(SIM) $(RM_OUT) tb_rm 2 $(RM_SRC) dv/unit/rm/tb_rm.sv +cases=$(RM_OUT)/cases \
		+rand_gap=4 +ready_gap=3 +sym_gap=3 +en_gap=16

# the unit stands alone until it is placed in the top level
lint-rm:
	verilator --lint-only -Wall --top-module dpk_rm rtl/lint.vlt $(RM_LIB) -f rtl/rm/rm.f
	slang --quiet --top dpk_rm $(RM_LIB) -f rtl/rm/rm.f

elab-rm:
	mkdir -p $(RM_OUT)
	printf '%s\n' $(RM_LIB) $$(cat rtl/rm/rm.f) > $(RM_OUT)/elab.f
	$(call ELAB_CMD,dpk_rm,$(RM_OUT)/elab.f)

# line and toggle coverage of the same two runs, built in Verilator because the simulator counts none
RM_COVER := $(RM_OUT)/cover

cover-rm: test-rm-model
	rm -rf $(RM_COVER)
	mkdir -p $(RM_COVER)/obj
	verilator --binary --timing --assert --coverage-line --coverage-toggle -j 2 -Wno-fatal -Wno-lint \
	  -Wno-style --top-module tb_rm -Mdir $(RM_COVER)/obj $(RM_SRC) dv/unit/rm/tb_rm.sv
	$(RM_COVER)/obj/Vtb_rm +cases=$(RM_OUT)/cases +verilator+seed+1 \
	  +verilator+coverage+file+$(RM_COVER)/run1.dat > $(RM_COVER)/run1.log
	grep -q '^PASS' $(RM_COVER)/run1.log
	$(RM_COVER)/obj/Vtb_rm +cases=$(RM_OUT)/cases +verilator+seed+2 +rand_gap=4 +ready_gap=3 \
	  +sym_gap=3 +en_gap=16 +verilator+coverage+file+$(RM_COVER)/run2.dat > $(RM_COVER)/run2.log
	grep -q '^PASS' $(RM_COVER)/run2.log
	verilator_coverage --annotate $(RM_COVER)/annotated --annotate-min 1 \
	  $(RM_COVER)/run1.dat $(RM_COVER)/run2.dat

# share domains of every register and output, from the elaborated netlist with the gadgets kept
RM_DOM := $(RM_OUT)/domains

check-rm-domains: venv
	mkdir -p $(RM_DOM)
	yosys -q -l $(RM_DOM)/yosys.log -p "read_slang --keep-hierarchy --top dpk_rm $(RM_LIB) \
	  $$(tr '\n' ' ' < rtl/rm/rm.f); hierarchy -top dpk_rm; proc; \
	  setattr -mod -set keep_hierarchy 1 dpk_hpc2_and\$$*; flatten; opt_clean; \
	  write_json $(RM_DOM)/netlist.json"
	$(PYTHON) dv/lib/share_domains.py dv/unit/rm/domains.py $(RM_DOM)/netlist.json
