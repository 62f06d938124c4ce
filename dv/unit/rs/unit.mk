RS_SRC := -f dv/unit/rs/rtl.f dv/chk/dpk_hpc3_chk.sv dv/chk/dpk_rs_chk.sv
RS_OUT := $(BUILD)/rs

UNIT_TESTS += test-rs

.PHONY: test-rs lint-rs elab-rs

# decode and encode at the three parameter sets and at n1 = 128, against reedsolo and the model;
# the second run adds gaps in the randomness and on both streams
test-rs: venv
	$(PYTHON) dv/unit/rs/rs_model.py dv/tests/cases/rs_cases.txt $(RS_OUT)/cases
	$(SIM) $(RS_OUT) tb_rs 1 $(RS_SRC) dv/unit/rs/tb_rs.sv +cases=$(RS_OUT)/cases
	$(SIM) $(RS_OUT) tb_rs 2 $(RS_SRC) dv/unit/rs/tb_rs.sv +cases=$(RS_OUT)/cases +gaps=1

lint-rs:
	verilator --lint-only -Wall --top-module dpk_rs dv/unit/rs/lint.vlt -f dv/unit/rs/rtl.f
	slang --quiet --top dpk_rs -f dv/unit/rs/rtl.f

elab-rs:
	$(call ELAB_CMD,dpk_rs,dv/unit/rs/rtl.f)
