[tasks]
keccak keccak_model
samp samp_model
mul mul_model
rm rm_model
rs rs_model
cmp cmp_model
reach_keccak keccak_model cover
reach_samp samp_model cover
reach_mul mul_model cover
reach_rm rm_model cover
reach_rs rs_model cover
reach_cmp cmp_model cover

[options]
~cover: mode prove
~cover: depth 2
cover: mode cover
reach_keccak: depth 8
reach_samp: depth 6
reach_mul: depth 16
reach_rm: depth 8
reach_rs: depth 20
reach_cmp: depth 10
# traces are simulated from the witness, because the solver takes minutes to dump every net
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
keccak_model: read_slang --top dpk_keccak_draw_fv -f keccak_fv.f
keccak_model: prep -top dpk_keccak_draw_fv
samp_model: read_slang --top dpk_samp_draw_fv -f samp_fv.f
samp_model: prep -top dpk_samp_draw_fv
mul_model: read_slang --top dpk_mul_draw_fv -f mul_fv.f
mul_model: prep -top dpk_mul_draw_fv
rm_model: read_slang --top dpk_rm_draw_fv -f rm_fv.f
rm_model: prep -top dpk_rm_draw_fv
rs_model: read_slang --top dpk_rs_draw_fv -f rs_fv.f
rs_model: prep -top dpk_rs_draw_fv
cmp_model: read_slang --top dpk_cmp_draw_fv -f cmp_fv.f
cmp_model: prep -top dpk_cmp_draw_fv
# the command decode becomes a rom, whose contents an induction step would otherwise leave free
cmp_model: memory_map
async2sync

[files]
dv/formal/draw/dpk_fv_draw_rules.sv
dv/formal/dpk_fv_reset.sv
dv/formal/draw/keccak_fv.f
dv/formal/draw/samp_fv.f
dv/formal/draw/mul_fv.f
dv/formal/draw/rm_fv.f
dv/formal/draw/rs_fv.f
dv/formal/draw/cmp_fv.f
rtl/lib/dpk_pkg.sv
rtl/lib/dpk_hpc1_and.sv
rtl/lib/dpk_hpc2_and.sv
rtl/lib/dpk_hpc3_and.sv
rtl/lib/dpk_gf_pkg.sv
rtl/lib/dpk_gf_mul.sv
rtl/conv/dpk_conv_pkg.sv
rtl/conv/dpk_conv_delay.sv
rtl/conv/dpk_conv_adder.sv
rtl/conv/dpk_conv_a2b.sv
rtl/keccak/dpk_keccak_pkg.sv
rtl/keccak/dpk_keccak_chi.sv
rtl/keccak/dpk_keccak_share.sv
rtl/keccak/dpk_keccak.sv
rtl/samp/dpk_samp_pkg.sv
rtl/samp/dpk_samp_barrett.sv
rtl/samp/dpk_samp_bytes.sv
rtl/samp/dpk_samp_match.sv
rtl/samp/dpk_samp_scale.sv
rtl/samp/dpk_samp_resolve.sv
rtl/samp/dpk_samp.sv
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
rtl/rm/dpk_rm_pkg.sv
rtl/rm/dpk_rm_b2a.sv
rtl/rm/dpk_rm_fht.sv
rtl/rm/dpk_rm_abs.sv
rtl/rm/dpk_rm_cmp.sv
rtl/rm/dpk_rm_rand.sv
rtl/rm/dpk_rm_enc.sv
rtl/rm/dpk_rm.sv
rtl/rs/dpk_rs_pkg.sv
rtl/rs/dpk_rs_zero.sv
rtl/rs/dpk_rs_inc.sv
rtl/rs/dpk_rs_ctrl.sv
rtl/rs/dpk_rs_pub.sv
rtl/rs/dpk_rs_forney.sv
rtl/rs/dpk_rs.sv
rtl/cmp/dpk_cmp_pkg.sv
rtl/cmp/dpk_cmp_zero.sv
rtl/cmp/dpk_cmp_pass.sv
rtl/cmp/dpk_cmp.sv
dv/formal/draw/dpk_keccak_draw_fv.sv
dv/formal/draw/dpk_samp_draw_fv.sv
dv/formal/draw/dpk_mul_draw_fv.sv
dv/formal/draw/dpk_rm_draw_fv.sv
dv/formal/draw/dpk_rs_draw_fv.sv
dv/formal/draw/dpk_cmp_draw_fv.sv
