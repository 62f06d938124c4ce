[tasks]
prove_m4 prove
prove_m6 prove
plain16 bmc
hide16 bmc
hide16_wrap bmc
hide17 bmc
reach_hide cover

[options]
bmc: mode bmc
bmc: depth 100
prove: mode prove
cover: mode cover
cover: depth 100

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
prove_m4: read_slang -G N=250 --top dpk_mul_fv -f mul_fv.f
prove_m6: read_slang -G N=383 --top dpk_mul_fv -f mul_fv.f
plain16: read_slang -G N=1000 --top dpk_mul_fv -f mul_fv.f
hide16: read_slang -G N=1000 -G Hiding=1 --top dpk_mul_fv -f mul_fv.f
hide16_wrap: read_slang -G N=1000 -G Hiding=1 -G T1=15 -G Jitter=7 --top dpk_mul_fv -f mul_fv.f
hide17: read_slang -G N=1025 -G Hiding=1 --top dpk_mul_fv -f mul_fv.f
reach_hide: read_slang -G N=1000 -G Hiding=1 -G T1=15 -G Jitter=7 --top dpk_mul_fv -f mul_fv.f
prep -top dpk_mul_fv
async2sync

[files]
dv/formal/mul/mul_fv.f
rtl/lib/dpk_pkg.sv
rtl/mul/dpk_mul_pkg.sv
rtl/mul/dpk_mul_rot.sv
rtl/mul/dpk_mul_mask.sv
rtl/mul/dpk_mul_branch.sv
rtl/mul/dpk_mul_wr.sv
rtl/mul/dpk_mul_prep.sv
rtl/mul/dpk_mul_ctrl.sv
rtl/mul/dpk_mul.sv
dv/formal/mul/dpk_mul_sweep_fv.sv
dv/formal/mul/dpk_mul_fv.sv
