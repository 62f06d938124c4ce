`verilator_config
// the shared package serves every unit, so a unit alone leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*dpk_pkg.sv"
