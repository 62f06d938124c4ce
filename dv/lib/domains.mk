# share domains of the masked units, from the elaborated netlist with the gadgets and clock gates
# kept as boxes; dpk_rm and dpk_cmp have their own targets in their unit.mk
DOM_OUT := $(BUILD)/domains
DOM_UNITS := keccak conv samp mul rs prng
DOM_BOXES := dpk_hpc1_and dpk_hpc2_and dpk_hpc3_and dpk_clk_gate
DOM_LIB := rtl/lib/dpk_pkg.sv rtl/lib/dpk_gf_pkg.sv rtl/lib/dpk_hpc1_and.sv \
  rtl/lib/dpk_hpc2_and.sv rtl/lib/dpk_hpc3_and.sv rtl/lib/dpk_gf_mul.sv rtl/lib/dpk_clk_gate.sv \
  $(MACRO_MODELS)

DOM_TOP_keccak := dpk_keccak
DOM_FILES_keccak := rtl/keccak/keccak.f
DOM_TOP_conv := dpk_conv
DOM_FILES_conv := rtl/conv/conv.f
DOM_TOP_samp := dpk_samp
DOM_FILES_samp := rtl/samp/samp.f
DOM_EXTRA_samp := $(shell cat rtl/conv/conv.f)
DOM_TOP_mul := dpk_mul
DOM_FILES_mul := rtl/mul/mul.f
DOM_TOP_rs := dpk_rs
DOM_FILES_rs := rtl/rs/rs.f
DOM_TOP_prng := dpk_prng_draw
DOM_FILES_prng := rtl/prng/prng.f

DOM_UNITS_KNOWN_FAIL :=

.PHONY: check-domains $(addprefix check-domains-,$(DOM_UNITS))
UNIT_TESTS += check-domains
TOP_TESTS_KNOWN_FAIL += $(addprefix check-domains-,$(DOM_UNITS_KNOWN_FAIL))

check-domains: $(addprefix check-domains-,$(filter-out $(DOM_UNITS_KNOWN_FAIL),$(DOM_UNITS))) \
  check-rm-domains check-cmp-domains

# a module that is not in the unit matches no box and is left alone; constant tables stay
# multiplexers, so that the labels pass through them
$(addprefix check-domains-,$(DOM_UNITS)): check-domains-%: venv
	mkdir -p $(DOM_OUT)/$*
	yosys -q -l $(DOM_OUT)/$*/yosys.log -p "read_slang --keep-hierarchy --top $(DOM_TOP_$*) \
	  $(DOM_LIB) $(DOM_EXTRA_$*) $$(tr '\n' ' ' < $(DOM_FILES_$*)); hierarchy -top $(DOM_TOP_$*); proc -norom; \
	  setattr -mod -set keep_hierarchy 1 $(foreach box,$(DOM_BOXES),$(box) $(box)\$$*); flatten; \
	  opt_clean; write_json $(DOM_OUT)/$*/netlist.json"
	$(PYTHON) dv/lib/share_domains.py $(or $(DOM_FACTS),dv/unit/$*/domains.py) $(DOM_OUT)/$*/netlist.json
