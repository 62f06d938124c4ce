rtl/rm/dpk_rm_pkg.sv
rtl/rm/dpk_rm_b2a.sv
rtl/rm/dpk_rm_fht.sv
rtl/rm/dpk_rm_abs.sv
rtl/rm/dpk_rm_cmp.sv
rtl/rm/dpk_rm_rand.sv
rtl/rm/dpk_rm_enc.sv
rtl/rm/dpk_rm.sv
