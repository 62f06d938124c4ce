dpk_pkg.sv
dpk_hpc3_and.sv
dpk_cmp_pkg.sv
dpk_cmp_zero.sv
dpk_cmp_pass.sv
dpk_cmp.sv
dpk_fv_reset.sv
dpk_cmp_select_fv.sv
