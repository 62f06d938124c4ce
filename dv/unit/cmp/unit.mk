CMP_LIB := rtl/lib/dpk_pkg.sv rtl/lib/dpk_hpc3_and.sv
CMP_SRC := -f dv/unit/cmp/rtl.f dv/chk/dpk_hpc3_chk.sv dv/chk/dpk_cmp_chk.sv
CMP_OUT := $(BUILD)/cmp

UNIT_TESTS += test-cmp

.PHONY: test-cmp lint-cmp elab-cmp check-cmp-domains

# matching and tampered compares, both select outcomes, key steps refused without exactly one
# complete select, the key port with aborts and a reset; the second run adds gaps on every stream,
# the randomness, the consumers and the enable
test-cmp: check-cmp-domains
	$(SIM) $(CMP_OUT) tb_cmp 1 $(CMP_SRC) dv/unit/cmp/tb_cmp.sv
	$(SIM) $(CMP_OUT) tb_cmp 2 $(CMP_SRC) dv/unit/cmp/tb_cmp.sv +gaps=1

# the unit stands alone until it is placed in the top level
lint-cmp:
	verilator --lint-only -Wall --top-module dpk_cmp dv/unit/cmp/lint.vlt -f dv/unit/cmp/rtl.f
	slang --quiet --top dpk_cmp -f dv/unit/cmp/rtl.f

elab-cmp:
	$(call ELAB_CMD,dpk_cmp,dv/unit/cmp/rtl.f)

# share domains of every register and output, from the elaborated netlist with the gadgets kept
CMP_DOM := $(CMP_OUT)/domains

check-cmp-domains: venv
	mkdir -p $(CMP_DOM)
	yosys -q -l $(CMP_DOM)/yosys.log -p "read_slang --keep-hierarchy --top dpk_cmp \
	  $(CMP_LIB) $$(tr '\n' ' ' < rtl/cmp/cmp.f); \
	  hierarchy -top dpk_cmp; proc; setattr -mod -set keep_hierarchy 1 dpk_hpc3_and\$$*; flatten; \
	  opt_clean; write_json $(CMP_DOM)/netlist.json"
	$(PYTHON) dv/lib/share_domains.py dv/unit/cmp/domains.py $(CMP_DOM)/netlist.json

# line and toggle coverage of the same two runs, built in Verilator because the simulator counts none
CMP_COVER := $(CMP_OUT)/cover

.PHONY: cover-cmp

cover-cmp:
	rm -rf $(CMP_COVER)
	mkdir -p $(CMP_COVER)/obj
	verilator --binary --timing --assert --coverage-line --coverage-toggle -j 2 -Wno-fatal -Wno-lint \
	  -Wno-style --top-module tb_cmp -Mdir $(CMP_COVER)/obj $(CMP_SRC) dv/unit/cmp/tb_cmp.sv
	$(CMP_COVER)/obj/Vtb_cmp +verilator+seed+1 +verilator+coverage+file+$(CMP_COVER)/run1.dat \
	  > $(CMP_COVER)/run1.log
	grep -q '^PASS' $(CMP_COVER)/run1.log
	$(CMP_COVER)/obj/Vtb_cmp +verilator+seed+2 +gaps=1 \
	  +verilator+coverage+file+$(CMP_COVER)/run2.dat > $(CMP_COVER)/run2.log
	grep -q '^PASS' $(CMP_COVER)/run2.log
	verilator_coverage --annotate $(CMP_COVER)/annotated --annotate-min 1 \
	  $(CMP_COVER)/run1.dat $(CMP_COVER)/run2.dat
