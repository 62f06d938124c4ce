rtl/mul/dpk_mul_pkg.sv
rtl/mul/dpk_mul_rot.sv
rtl/mul/dpk_mul_mask.sv
rtl/mul/dpk_mul_branch.sv
rtl/mul/dpk_mul_wr.sv
rtl/mul/dpk_mul_gated_reg.sv
rtl/mul/dpk_mul_prep.sv
rtl/mul/dpk_mul_ctrl.sv
rtl/mul/dpk_mul.sv
