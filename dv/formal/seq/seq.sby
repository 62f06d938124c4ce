[tasks]
sweep
reach cover

[options]
sweep: mode prove
sweep: depth 30
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --top dpk_seq_fv -f seq_fv.f
prep -top dpk_seq_fv
async2sync

[files]
dv/formal/dpk_fv_reset.sv
dv/formal/seq/seq_fv.f
rtl/lib/dpk_pkg.sv
rtl/seq/dpk_seq_pkg.sv
rtl/seq/dpk_seq_rom.sv
rtl/seq/dpk_seq_reseed.sv
rtl/seq/dpk_seq.sv
dv/formal/seq/dpk_seq_fv.sv
