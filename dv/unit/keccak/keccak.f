rtl/lib/dpk_pkg.sv
rtl/lib/dpk_hpc3_and.sv
-f rtl/keccak/keccak.f
dv/chk/dpk_hpc3_chk.sv
dv/chk/dpk_keccak_chk.sv
dv/unit/keccak/dpk_keccak_tb.sv
