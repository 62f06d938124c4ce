dpk_pkg.sv
dpk_hpc3_and.sv
dpk_keccak_pkg.sv
dpk_keccak_chi.sv
dpk_keccak_share.sv
dpk_keccak.sv
dpk_fv_reset.sv
dpk_fv_draw_rules.sv
dpk_keccak_draw_fv.sv
