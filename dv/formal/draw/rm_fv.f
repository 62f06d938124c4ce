dpk_pkg.sv
dpk_hpc2_and.sv
dpk_conv_pkg.sv
dpk_conv_delay.sv
dpk_conv_adder.sv
dpk_conv_a2b.sv
dpk_rm_pkg.sv
dpk_rm_b2a.sv
dpk_rm_fht.sv
dpk_rm_abs.sv
dpk_rm_cmp.sv
dpk_rm_rand.sv
dpk_rm_enc.sv
dpk_rm.sv
dpk_fv_reset.sv
dpk_fv_draw_rules.sv
dpk_rm_draw_fv.sv
