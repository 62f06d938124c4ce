[tasks]
keyport
reach cover

[options]
keyport: mode prove
keyport: depth 6
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top dpk_cmp_fv -f cmp_fv.f
prep -top dpk_cmp_fv
async2sync

[files]
dv/formal/dpk_fv_reset.sv
dv/formal/cmp/cmp_fv.f
rtl/lib/dpk_pkg.sv
rtl/lib/dpk_hpc3_and.sv
rtl/cmp/dpk_cmp_pkg.sv
rtl/cmp/dpk_cmp_zero.sv
rtl/cmp/dpk_cmp.sv
dv/formal/cmp/dpk_cmp_fv.sv
