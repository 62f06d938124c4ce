rtl/seq/dpk_seq_pkg.sv
rtl/seq/dpk_seq_rom.sv
rtl/seq/dpk_seq_reseed.sv
rtl/seq/dpk_seq.sv
