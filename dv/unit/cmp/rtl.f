rtl/lib/dpk_pkg.sv
rtl/lib/dpk_hpc3_and.sv
-f rtl/cmp/cmp.f
