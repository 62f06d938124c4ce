[tasks]
tail1 bmc
tail44 bmc
whole bmc
prove44 prove
prove1 prove
prove0 prove
prove_m4 prove
prove_m6 prove
reach cover
prove44c1 prove

[options]
bmc: mode bmc
bmc: depth 46
prove: mode prove
reach: mode cover
reach: depth 46

[engines]
bmc: abc bmc3
prove: abc pdr
reach: smtbmc yices

[script]
tail1: read_slang -G N=257 --top dpk_mul_fv -f mul_fv.f
tail44: read_slang -G N=300 --top dpk_mul_fv -f mul_fv.f
whole: read_slang -G N=320 --top dpk_mul_fv -f mul_fv.f
prove44: read_slang -G N=300 --top dpk_mul_fv -f mul_fv.f
prove1: read_slang -G N=257 --top dpk_mul_fv -f mul_fv.f
prove0: read_slang -G N=320 --top dpk_mul_fv -f mul_fv.f
prove44c1: read_slang -G N=300 -G LanesLog2Max=0 -G WeightMax=2 --top dpk_mul_fv -f mul_fv.f
prove_m4: read_slang -G N=250 --top dpk_mul_fv -f mul_fv.f
prove_m6: read_slang -G N=383 --top dpk_mul_fv -f mul_fv.f
reach: read_slang -G N=300 --top dpk_mul_fv -f mul_fv.f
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
