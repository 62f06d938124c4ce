[tasks]
plain_m4
plain_m6
plain_m16
hide_m16
hide_m16_wrap
hide_m17
reach_hide cover

[options]
~cover: mode prove
~cover: depth 2
cover: mode cover
cover: depth 100
# traces are simulated from the witness, because the solver takes minutes to dump every net
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
plain_m4: read_slang -G N=250 --top dpk_mul_fv -f mul_fv.f
plain_m6: read_slang -G N=383 --top dpk_mul_fv -f mul_fv.f
plain_m16: read_slang -G N=1000 --top dpk_mul_fv -f mul_fv.f
hide_m16: read_slang -G N=1000 -G Hiding=1 --top dpk_mul_fv -f mul_fv.f
hide_m16_wrap: read_slang -G N=1000 -G Hiding=1 -G T1=15 -G Jitter=7 --top dpk_mul_fv -f mul_fv.f
hide_m17: read_slang -G N=1025 -G Hiding=1 --top dpk_mul_fv -f mul_fv.f
reach_hide: read_slang -G N=1000 -G Hiding=1 -G T1=15 -G Jitter=7 -G Steady=1 -G LanesLog2Max=0 -G WeightMax=2 --top dpk_mul_fv -f mul_fv.f
prep -top dpk_mul_fv
async2sync

[files]
dv/formal/mul/mul_fv.f
rtl/lib/dpk_pkg.sv
dv/formal/mul/dpk_clk_gate_fv.sv
rtl/mul/dpk_mul_pkg.sv
rtl/mul/dpk_mul_rot.sv
rtl/mul/dpk_mul_mask.sv
rtl/mul/dpk_mul_branch.sv
rtl/mul/dpk_mul_wr.sv
dv/formal/mul/dpk_mul_gated_reg_fv.sv
rtl/mul/dpk_mul_prep.sv
rtl/mul/dpk_mul_ctrl.sv
rtl/mul/dpk_mul.sv
dv/formal/mul/dpk_mul_sweep_fv.sv
dv/formal/mul/dpk_mul_fv.sv
