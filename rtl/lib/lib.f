rtl/lib/dpk_pkg.sv
rtl/lib/dpk_ram_1p.sv
rtl/lib/dpk_ram_1r1w.sv
rtl/lib/dpk_fifo.sv
rtl/lib/dpk_sync2.sv
rtl/lib/dpk_pulse_catch.sv
rtl/lib/dpk_rst_sync.sv
rtl/lib/dpk_hpc1_and.sv
rtl/lib/dpk_hpc2_and.sv
rtl/lib/dpk_hpc3_and.sv
rtl/lib/dpk_gf_pkg.sv
rtl/lib/dpk_gf_mul.sv
rtl/lib/dpk_clk_gate.sv
