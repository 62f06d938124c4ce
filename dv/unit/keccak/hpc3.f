rtl/lib/dpk_hpc3_and.sv
dv/chk/dpk_hpc3_chk.sv
dv/unit/keccak/dpk_hpc3_tb.sv
