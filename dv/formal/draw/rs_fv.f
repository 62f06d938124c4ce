dpk_pkg.sv
dpk_gf_pkg.sv
dpk_hpc3_and.sv
dpk_gf_mul.sv
dpk_rs_pkg.sv
dpk_rs_zero.sv
dpk_rs_inc.sv
dpk_rs_ctrl.sv
dpk_rs_pub.sv
dpk_rs_forney.sv
dpk_rs.sv
dpk_fv_reset.sv
dpk_fv_draw_rules.sv
dpk_rs_draw_fv.sv
