rtl/lib/dpk_pkg.sv
rtl/lib/dpk_gf_pkg.sv
rtl/lib/dpk_hpc3_and.sv
rtl/lib/dpk_gf_mul.sv
-f rtl/rs/rs.f
