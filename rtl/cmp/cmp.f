rtl/cmp/dpk_cmp_pkg.sv
rtl/cmp/dpk_cmp_zero.sv
rtl/cmp/dpk_cmp_pass.sv
rtl/cmp/dpk_cmp.sv
