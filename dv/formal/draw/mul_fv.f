dpk_pkg.sv
dpk_clk_gate_fv.sv
dpk_mul_pkg.sv
dpk_mul_rot.sv
dpk_mul_mask.sv
dpk_mul_branch.sv
dpk_mul_wr.sv
dpk_mul_gated_reg_fv.sv
dpk_mul_prep.sv
dpk_mul_ctrl.sv
dpk_mul.sv
dpk_fv_reset.sv
dpk_fv_draw_rules.sv
dpk_mul_draw_fv.sv
