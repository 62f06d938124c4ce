dv/chk/dpk_axi_chk.sv
dv/chk/dpk_axil_chk.sv
dv/chk/dpk_conv_chk.sv
dv/chk/dpk_dma_chk.sv
dv/chk/dpk_dma_order_chk.sv
dv/chk/dpk_fifo_chk.sv
dv/chk/dpk_handshake_chk.sv
dv/chk/dpk_host_chk.sv
dv/chk/dpk_pulse_catch_chk.sv
dv/chk/dpk_hpc3_chk.sv
dv/chk/dpk_keccak_chk.sv
dv/chk/dpk_mul_chk.sv
dv/chk/dpk_mul_rand_chk.sv
dv/chk/dpk_mul_gate_chk.sv
dv/chk/dpk_p2_chk.sv
dv/chk/dpk_p4_chk.sv
dv/chk/dpk_p5_chk.sv
dv/chk/dpk_prng_chk.sv
dv/chk/dpk_rm_chk.sv
dv/chk/dpk_rm_b2a_chk.sv
dv/chk/dpk_rm_cmp_chk.sv
dv/chk/dpk_cmp_chk.sv
dv/chk/dpk_rm_fht_chk.sv
dv/chk/dpk_rs_chk.sv
dv/chk/dpk_samp_chk.sv
dv/chk/dpk_route_align_chk.sv
dv/chk/dpk_route_chk.sv
dv/chk/dpk_seq_chk.sv
dv/unit/mul/dpk_mul_bind.sv
dv/chk/dpk_prng_gate_chk.sv
dv/unit/prng/dpk_prng_bind.sv
dv/chk/dpk_power_chk.sv
dv/chk/dpk_top_chk.sv
