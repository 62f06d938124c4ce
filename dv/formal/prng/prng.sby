[tasks]
fields proof
progress proof
reach cover

[options]
proof: mode prove
proof: depth 2
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
~progress: read_slang --top dpk_prng_fv -f prng_fv.f
progress: read_slang -G Progress=1 --top dpk_prng_fv -f prng_fv.f
prep -top dpk_prng_fv
async2sync

[files]
dv/formal/dpk_fv_reset.sv
dv/formal/prng/prng_fv.f
rtl/lib/dpk_pkg.sv
rtl/prng/dpk_prng_pkg.sv
rtl/prng/dpk_prng_round.sv
rtl/prng/dpk_prng_core.sv
rtl/prng/dpk_prng_health.sv
dv/formal/prng/dpk_prng_draw_slot_fv.sv
rtl/prng/dpk_prng_draw.sv
rtl/prng/dpk_prng.sv
dv/formal/prng/dpk_prng_fv.sv
