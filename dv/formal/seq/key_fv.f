dpk_pkg.sv
dpk_seq_pkg.sv
dpk_seq_rom.sv
dpk_seq_reseed.sv
dpk_seq.sv
dpk_fv_reset.sv
dpk_seq_key_fv.sv
