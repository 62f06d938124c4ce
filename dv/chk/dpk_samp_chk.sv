// the checker takes whole ports and reads only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
module dpk_samp_chk
  import dpk_pkg::*;
  import dpk_samp_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               seq_samp_en_i,
    input logic                               seq_samp_clear_i,
    input logic                               seq_samp_start_i,
    input dpk_samp_cmd_t                      seq_samp_cmd_i,
    input logic                               samp_seq_done_o,
    input dpk_strm_t                          keccak_samp_strm0_i,
    input dpk_strm_t                          keccak_samp_strm1_i,
    input logic                               samp_keccak_ready_o,
    input dpk_coef_req_t                      samp_coef0_req_o,
    input dpk_coef_req_t                      samp_coef1_req_o,
    input dpk_dense_req_t                     samp_dense_req_o,
    input logic                               prng_samp_valid_i,
    input logic                               samp_prng_draw_o,
    input logic                               samp_conv_adv_o,
    input dpk_samp_state_e                    state_q,
    input logic                               store,
    input logic                               accept_at_output,
    input logic                               write_slot,
    input logic            [    BankSize-1:0] accept_q,
    input logic            [     CoefAddrW:0] step_q,
    input logic            [     CoefAddrW:0] wp_q,
    input logic                               vect_take,
    input logic                               word_mode_q,
    input logic                               ctrl_en,
    input logic                               in_pipe,
    input logic                               in_match,
    input logic            [     CoefAddrW:0] rp_q,
    input logic            [     CoefAddrW:0] sp_q,
    input logic            [     CoefAddrW:0] left_q,
    input logic            [             4:0] settle_q,
    input logic            [   InflightW-1:0] inflight_q,
    input dpk_samp_state_e                    state_d,
    input logic                               extract,
    input logic            [             2:0] skip,
    input logic            [BufferCountW-1:0] byte_count,
    input logic            [BufferCountW-1:0] sample_bytes,
    input logic            [             7:0] run_left_q,
    input logic            [             7:0] weight_q,
    input logic                               chunk_q,
    input logic                               pad_q,
    input logic                               chunk_hold,
    input logic            [     CoefAddrW:0] avail,
    input logic            [     CoefAddrW:0] vec_end_q,
    input logic            [     CoefAddrW:0] final_end
);

  /* verilator lint_off SYNCASYNCNET */

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  logic in_fill;

  assign in_fill = (state_q == StFill) || (state_q == StDrain);

  // randomness handshake
  logic rand_need, rand_stall;
  logic [$bits(dpk_samp_state_e)+5*(CoefAddrW+1)+5+InflightW+BankSize+8-1:0] frozen;

  assign rand_need = seq_samp_en_i && !seq_samp_clear_i && (in_pipe || in_match);
  assign rand_stall = rand_need && !prng_samp_valid_i;
  assign frozen = {
    state_q, wp_q, rp_q, sp_q, left_q, step_q, settle_q, inflight_q, accept_q, run_left_q
  };

  draw_needs_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      samp_prng_draw_o |-> prng_samp_valid_i && seq_samp_en_i && !seq_samp_clear_i);

  draw_issue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rand_need && prng_samp_valid_i |-> samp_prng_draw_o);

  rand_stall_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rand_stall |-> !samp_keccak_ready_o);

  rand_stall_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rand_stall |=> reset_seen_q || $stable(
      frozen
  ) && !samp_seq_done_o);

  conv_moves_with_draw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) samp_conv_adv_o |-> samp_prng_draw_o);

  no_draw_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == StIdle) || (state_q == StVect) || (state_q == StDone) |-> !samp_prng_draw_o);

  // squeeze stream: share domains in step, and data held while the sampler fills
  stream_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keccak_samp_strm0_i.valid == keccak_samp_strm1_i.valid);

  stream_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keccak_samp_strm0_i.valid && !samp_keccak_ready_o && (state_q == StFill)
          && !seq_samp_clear_i |=> reset_seen_q || seq_samp_clear_i || !seq_samp_en_i || (keccak_samp_strm0_i.valid
          && (keccak_samp_strm0_i.data == $past(
      keccak_samp_strm0_i.data
  )) && (keccak_samp_strm1_i.data == $past(
      keccak_samp_strm1_i.data
  ))));

  ready_only_when_taking_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      samp_keccak_ready_o |-> (state_q == StFill) || (state_q == StVect) || word_mode_q);

  // coefficient rams move in step, and only while enabled
  coef_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      samp_coef0_req_o.cs == samp_coef1_req_o.cs && samp_coef0_req_o.we == samp_coef1_req_o.we
          && samp_coef0_req_o.addr == samp_coef1_req_o.addr);

  coef_quiet_when_disabled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seq_samp_en_i |-> !samp_coef0_req_o.cs && !samp_dense_req_o.cs);

  // the opened threshold carry is the only write enable of a fresh sample
  fill_write_needs_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      samp_coef0_req_o.cs && samp_coef0_req_o.we && in_fill
          |-> store && (word_mode_q || accept_at_output));

  // the opened accept bit is the only write enable of a final slot
  slot_write_needs_accept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      samp_coef0_req_o.cs && samp_coef0_req_o.we && (state_q == StWrite) && !word_mode_q
          |-> write_slot && accept_q[step_q[BankIdxW-1:0]]);

  // word mode stores its samples while it checks, with the ram port going to the store first
  word_store_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      samp_coef0_req_o.cs && samp_coef0_req_o.we && word_mode_q && (state_q != StWrite)
          && (state_q != StChain) |-> store);

  word_store_wins_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_mode_q && store |-> samp_coef0_req_o.cs && samp_coef0_req_o.we);

  // the three vectors fit the coefficient ram without wrapping
  word_command_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_samp_en_i && seq_samp_start_i && (seq_samp_cmd_i.mode == SampFixedWeight)
          |-> (32'(seq_samp_cmd_i.base) + 32'(seq_samp_cmd_i.vectors) * 32'(seq_samp_cmd_i.weight)
          <= CoefDepth) && (seq_samp_cmd_i.weight != '0) && (seq_samp_cmd_i.vectors != '0));

  // word mode opens nothing: every slot of a bank is written back, replaced or not
  word_writes_every_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_mode_q && ctrl_en && !seq_samp_clear_i && (state_q == StWrite)
          |-> samp_coef0_req_o.cs && samp_coef0_req_o.we);

  word_keeps_accept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_mode_q && !seq_samp_clear_i |=> reset_seen_q || $stable(
      accept_q
  ) || seq_samp_clear_i);

  slot_pointer_follows_accept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_samp_en_i && !seq_samp_clear_i && (state_q == StWrite) && !word_mode_q
          |=> reset_seen_q || wp_q == $past(
      wp_q
  ) + (CoefAddrW + 1)'($past(
      write_slot
  )));

  no_write_elsewhere_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      samp_coef0_req_o.cs && samp_coef0_req_o.we
          |-> in_fill || (state_q == StWrite) || (word_mode_q && (store || state_q == StChain)));

  // runs of weight values: the bytes skipped after a run are in the buffer, and a run that starts
  // on a new stream word finds the buffer holding whole words
  skip_in_buffer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      extract |-> byte_count >= sample_bytes + BufferCountW'(skip));

  run_starts_on_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      extract && (chunk_q || pad_q) && (run_left_q == weight_q) |-> byte_count[2:0] == '0);

  // a vector with another after it fills whole chunks from an empty store, inside the vectors,
  // and the next vector starts on a fresh chunk
  chunk_fill_from_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_en && !seq_samp_clear_i && (state_q == StPlan) && (state_d == StFill) && chunk_hold
          |-> (avail == '0) && (byte_count == '0) && (run_left_q == weight_q));

  chunk_fill_inside_vectors_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_hold && store && in_fill |-> sp_q < final_end);

  chunk_vector_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == StPlan) && chunk_q && (wp_q == vec_end_q) && (wp_q != final_end)
          |-> (byte_count == '0) && (run_left_q == weight_q));

  // dense writes only for SampleVect
  dense_only_in_vect_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      samp_dense_req_o.cs |-> (state_q == StVect) && vect_take);

  // done is one pulse per command
  done_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) samp_seq_done_o |=> reset_seen_q || !samp_seq_done_o);

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_samp_en_i && seq_samp_start_i |-> state_q == StIdle);

  disabled_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_samp_en_i |=> reset_seen_q || $stable(
      state_q
  ) && $stable(
      wp_q
  ));

  /* verilator lint_on SYNCASYNCNET */

  // a sample leaves the conversion pipeline only on a cycle in which the pipeline advances
  assert property (@(posedge clk_i) disable iff (!rst_ni) store |-> samp_conv_adv_o);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dpk_samp dpk_samp_chk u_samp_chk (.*);
