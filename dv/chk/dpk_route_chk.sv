module dpk_route_chk
  import dpk_pkg::*;
  import dpk_seq_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            to_absorb,
    input logic            to_write,
    input logic            to_dense,
    input logic            to_scratch,
    input logic            dense_wr_valid,
    input logic            scratch_wr_valid,
    input logic            write_share1,
    input dpk_strm_t       align_out_strm0,
    input logic            align_out_ready,
    input dpk_strm_t       route_keccak_abs_strm0_o,
    input logic            keccak_abs_ready_i,
    input dpk_strm_t       route_dma_wr_strm0_o,
    input dpk_strm_t       route_dma_wr_strm1_o,
    input logic            dma_wr_ready0_i,
    input logic            dma_wr_ready1_i,
    input logic            to_ct,
    input logic            to_acc_xor,
    input logic            to_cmp,
    input logic            ct_wr_valid,
    input logic            xor_write,
    input dpk_strm_t       ct_cmp_strm_o,
    input logic            cmp_ct_ready_i,
    input dpk_ct_req_t     ct_req_o,
    input dpk_acc_wr_req_t acc1_wr_o,
    input logic            seq_route_zero_i,

    // streams into and out of the compare unit
    input dpk_route_cfg_t                    seq_route_cfg_i,
    input dpk_src_e                          align_src,
    input dpk_strm_t                         align_in_strm0,
    input dpk_strm_t                         align_in_strm1,
    input dpk_strm_t                         keccak_sqz_strm0_i,
    input logic                              sqz_ready_o,
    input dpk_strm_t                         keccak_cmp_strm0_o,
    input dpk_strm_t                         keccak_cmp_strm1_o,
    input logic                              cmp_keccak_ready_i,
    input dpk_strm_t                         keccak_samp_strm0_o,
    input logic                              wr_cmp_ready_o,
    input dpk_strm_t                         scratch_cmp_strm0_o,
    input logic           [CmpKeyCountW-1:0] sqz_cmp_count_q
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  logic align_take, absorb_take, write_take;
  assign align_take = align_out_strm0.valid && align_out_ready;
  assign absorb_take = route_keccak_abs_strm0_o.valid && keccak_abs_ready_i;
  assign write_take = write_share1 ? route_dma_wr_strm1_o.valid && dma_wr_ready1_i
                                   : route_dma_wr_strm0_o.valid && dma_wr_ready0_i;

  // every sink of the aligned stream takes a word exactly when the aligner gives it
  absorb_with_aligner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_absorb |-> absorb_take == align_take);

  write_with_aligner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_write |-> write_take == align_take);

  dense_with_aligner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_dense |-> dense_wr_valid == align_take);

  scratch_with_aligner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_scratch |->
      scratch_wr_valid == align_take);

  no_absorb_unrouted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !to_absorb |->
      !route_keccak_abs_strm0_o.valid);

  ct_with_aligner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_ct |-> ct_wr_valid == align_take);

  xor_with_aligner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_acc_xor |-> xor_write == align_take);

  cmp_with_aligner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_cmp |->
      (ct_cmp_strm_o.valid && cmp_ct_ready_i) == align_take);

  no_cmp_unrouted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !to_cmp |-> !ct_cmp_strm_o.valid);

  // public words go into accumulator share 0 only
  xor_share0_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_acc_xor |-> !acc1_wr_o.cs);

  // the ciphertext ram is written by the ciphertext read and the sweep only
  ct_write_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ct_req_o.cs && ct_req_o.we |-> seq_route_zero_i || ct_wr_valid);

  ct_write_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ct_req_o.cs && ct_req_o.we && seq_route_zero_i |-> ct_req_o.wdata == '0);

  // a share-1 write leaves the share-0 write stream at zero and the other way round
  write_one_domain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_write |->
      (write_share1 ? route_dma_wr_strm0_o == '0 : route_dma_wr_strm1_o == '0));

  // a squeeze word goes to the compare unit only on its route, at most four per step, and then to
  // no other sink
  logic sqz_cmp_take;
  assign sqz_cmp_take = keccak_cmp_strm0_o.valid && cmp_keccak_ready_i;

  keccak_cmp_routed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_route_cfg_i.keccak_to_cmp |->
      keccak_cmp_strm0_o == '0 && keccak_cmp_strm1_o == '0);

  keccak_cmp_words_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sqz_cmp_count_q <= CmpKeyCountW'(CmpKeyWords));

  keccak_cmp_one_sink_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keccak_cmp_strm0_o.valid |->
      !scratch_wr_valid && !keccak_samp_strm0_o.valid);

  keccak_cmp_handshake_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keccak_cmp_strm0_o.valid |->
      (sqz_cmp_take == (keccak_sqz_strm0_i.valid && sqz_ready_o)));

  // the key share from the compare unit enters the aligner in its own domain only
  cmp_write_one_domain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) align_src == SrcCmp |->
      (seq_route_cfg_i.dma_share ? align_in_strm0.data == '0 : align_in_strm1 == '0));

  cmp_write_routed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_cmp_ready_o |-> align_src == SrcCmp);

  // the scratch feeds the compare unit only for the key load of encapsulation
  scratch_cmp_routed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_route_cfg_i.scratch_to_cmp |->
      !scratch_cmp_strm0_o.valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_route dpk_route_chk u_route_chk (.*);
