[tasks]
admit job
reach cover job
rings ring
reach_rings cover ring

[options]
admit: mode prove
admit: depth 8
rings: mode prove
rings: depth 2
reach: depth 30
reach_rings: depth 20
cover: mode cover

[engines]
smtbmc yices

[script]
job: read_slang --top dpk_host_fv -f host_fv.f
job: prep -top dpk_host_fv
# ring sizes of at most 8 entries, and a guided environment for the covers, see the harness
rings: read_slang -G RingLimit=8 --top dpk_host_ring_fv -f host_fv.f
reach_rings: read_slang -G Guided=1 --top dpk_host_ring_fv -f host_fv.f
ring: prep -top dpk_host_ring_fv
async2sync

[files]
dv/formal/dpk_fv_reset.sv
dv/formal/host/host_fv.f
rtl/lib/dpk_pkg.sv
rtl/host/dpk_host_pkg.sv
rtl/host/dpk_host_mul.sv
rtl/host/dpk_host_layout_check.sv
rtl/host/dpk_host_param_check.sv
rtl/host/dpk_host_job.sv
rtl/host/dpk_host_ctx.sv
rtl/host/dpk_host_regs.sv
dv/formal/host/dpk_host_fv.sv
dv/formal/host/dpk_host_ring_fv.sv
