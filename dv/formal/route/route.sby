[tasks]
steps seq
reach seq cover
hold align
reach_hold align cover

[options]
seq: mode prove
align: mode prove
cover: mode cover
reach: depth 40
reach_hold: depth 12

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
seq: read_slang --top dpk_route_step_fv -f route_fv.f
seq: prep -top dpk_route_step_fv
align: read_slang --top dpk_route_align_fv -f align_fv.f
align: prep -top dpk_route_align_fv
async2sync

[files]
dv/formal/dpk_fv_reset.sv
rtl/lib/dpk_pkg.sv
seq: dv/formal/route/route_fv.f
seq: rtl/seq/dpk_seq_pkg.sv
seq: rtl/seq/dpk_seq_rom.sv
seq: rtl/seq/dpk_seq_reseed.sv
seq: rtl/seq/dpk_seq.sv
seq: dv/formal/route/dpk_route_step_fv.sv
align: dv/formal/route/align_fv.f
align: rtl/top/dpk_route_align.sv
align: dv/formal/route/dpk_route_align_fv.sv
