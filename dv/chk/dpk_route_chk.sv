module dpk_route_chk
  import dpk_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      to_absorb,
    input logic      to_write,
    input logic      to_dense,
    input logic      to_scratch,
    input logic      dense_wr_valid,
    input logic      scratch_wr_valid,
    input logic      write_share1,
    input dpk_strm_t align_out_strm0,
    input logic      align_out_ready,
    input dpk_strm_t route_keccak_abs_strm0_o,
    input logic      keccak_abs_ready_i,
    input dpk_strm_t route_dma_wr_strm0_o,
    input dpk_strm_t route_dma_wr_strm1_o,
    input logic      dma_wr_ready0_i,
    input logic      dma_wr_ready1_i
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

  // a share-1 write leaves the share-0 write stream at zero and the other way round
  write_one_domain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_write |->
      (write_share1 ? route_dma_wr_strm0_o == '0 : route_dma_wr_strm1_o == '0));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_route dpk_route_chk u_route_chk (.*);
