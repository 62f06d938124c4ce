[tasks]
admit
reach cover

[options]
admit: mode prove
admit: depth 8
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang --top dpk_host_fv -f host_fv.f
prep -top dpk_host_fv
async2sync

[files]
dv/formal/host/host_fv.f
rtl/lib/dpk_pkg.sv
rtl/host/dpk_host_pkg.sv
rtl/host/dpk_host_mul.sv
rtl/host/dpk_host_layout_check.sv
rtl/host/dpk_host_param_check.sv
rtl/host/dpk_host_job.sv
dv/formal/host/dpk_host_fv.sv
