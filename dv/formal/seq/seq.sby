[tasks]
sweep sweep_model
reach sweep_model cover
keys key_model

[options]
~cover: mode prove
cover: mode cover
cover: depth 40

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
sweep_model: read_slang --top dpk_seq_fv -f seq_fv.f
sweep_model: prep -top dpk_seq_fv
key_model: read_slang --top dpk_seq_key_fv -f key_fv.f
key_model: prep -top dpk_seq_key_fv
async2sync

[files]
dv/formal/dpk_fv_reset.sv
sweep_model: dv/formal/seq/seq_fv.f
key_model: dv/formal/seq/key_fv.f
rtl/lib/dpk_pkg.sv
rtl/seq/dpk_seq_pkg.sv
rtl/seq/dpk_seq_rom.sv
rtl/seq/dpk_seq_reseed.sv
rtl/seq/dpk_seq.sv
sweep_model: dv/formal/seq/dpk_seq_fv.sv
key_model: dv/formal/seq/dpk_seq_key_fv.sv
