// the checker takes whole ports and reads only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
module dpk_rm_chk
  import dpk_pkg::*;
  import dpk_rm_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             seq_rm_en_i,
    input logic                             seq_rm_clear_i,
    input logic                             seq_rm_start_i,
    input logic                             rm_seq_done_o,
    input dpk_acc_rd_req_t                  rm_acc0_rd_o,
    input dpk_acc_rd_req_t                  rm_acc1_rd_o,
    input dpk_acc_wr_req_t                  rm_acc0_wr_o,
    input dpk_acc_wr_req_t                  rm_acc1_wr_o,
    input dpk_sym_t                         rm_rs_sym0_o,
    input dpk_sym_t                         rm_rs_sym1_o,
    input logic                             rs_rm_ready_i,
    input dpk_sym_t                         rs_rm_sym0_i,
    input dpk_sym_t                         rs_rm_sym1_i,
    input logic                             rm_rs_ready_o,
    input logic                             prng_rm_valid_i,
    input logic                             rm_prng_draw_o,
    input logic                             adv,
    input logic                             unit_clear,
    input dpk_rm_mode_e                     mode_q,
    input logic                             dec_busy_q,
    input logic                             done_q,
    input logic                             ld_run_q,
    input logic              [         2:0] ld_byte_q,
    input logic              [AccAddrW-1:0] ld_addr_q,
    input logic              [         7:0] ld_copy_q,
    input logic              [         7:0] ld_count_q,
    input dpk_rm_fht_state_e                fht_state_q,
    input logic              [         2:0] fht_level_q,
    input logic              [    IdxW-1:0] fht_count_q,
    input logic                             sum_full_q,
    input logic              [   Lanes-1:0] lane0_q,
    input logic              [   Lanes-1:0] lane1_q,
    input logic                             sym_valid_q,
    input logic              [         7:0] sym0_q,
    input logic              [         7:0] sym1_q,
    input logic              [         7:0] sym_count_q
);

  /* verilator lint_off SYNCASYNCNET */

  // the draw is wider than every field the decoder takes from it
  if (RandUsedW > RandSampW) begin : g_rand_width
    $error("dpk_rm_chk: %0d random bits a cycle, the draw has %0d", RandUsedW, RandSampW);
  end

  // randomness: every advancing cycle takes one fresh draw, and the gadgets move on no other
  draw_needs_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rm_prng_draw_o |-> prng_rm_valid_i);

  draw_is_advance_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rm_prng_draw_o == adv);

  draw_only_decoding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_prng_draw_o |-> seq_rm_en_i && dec_busy_q && (mode_q == RmDecode));

  // accumulator ports: share domains in step, quiet while disabled, no writes while decoding
  reads_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_acc0_rd_o.cs == rm_acc1_rd_o.cs && rm_acc0_rd_o.addr == rm_acc1_rd_o.addr);

  writes_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_acc0_wr_o.cs == rm_acc1_wr_o.cs && rm_acc0_wr_o.addr == rm_acc1_wr_o.addr);

  acc_quiet_when_disabled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seq_rm_en_i |-> !rm_acc0_rd_o.cs && !rm_acc0_wr_o.cs);

  no_write_decoding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rm_acc0_wr_o.cs |-> mode_q == RmEncode);

  // symbol streams
  sym_out_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_rs_sym0_o.valid == rm_rs_sym1_o.valid && rm_rs_sym0_o.last == rm_rs_sym1_o.last);

  sym_out_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_rs_sym0_o.valid && !rs_rm_ready_i && !seq_rm_clear_i |=> seq_rm_clear_i || !seq_rm_en_i
          || (rm_rs_sym0_o.valid && $stable(
      rm_rs_sym0_o
  ) && $stable(
      rm_rs_sym1_o
  )));

  sym_out_only_decoding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_rs_sym0_o.valid |-> mode_q == RmDecode);

  sym_in_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_rs_ready_o && rs_rm_sym0_i.valid |-> rs_rm_sym1_i.valid);

  sym_in_only_encoding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_rs_ready_o |-> seq_rm_en_i && (mode_q == RmEncode));

  // commands
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_rm_en_i && seq_rm_start_i && !seq_rm_clear_i |-> !dec_busy_q && !sym_valid_q);

  done_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_seq_done_o |-> !rm_prng_draw_o && !rm_acc0_rd_o.cs && !rm_acc0_wr_o.cs);

  // nothing moves while the unit is disabled
  disabled_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_rm_en_i |=> $stable(
      {mode_q, dec_busy_q, done_q, ld_run_q, ld_byte_q, ld_addr_q, ld_copy_q, ld_count_q}
  ) && $stable(
      {fht_state_q, fht_level_q, fht_count_q, sum_full_q, lane0_q, lane1_q}
  ) && $stable(
      {sym_valid_q, sym0_q, sym1_q, sym_count_q}
  ));

  // a clear zeroes the control and every secret register
  zero_after_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_clear |=>
      {dec_busy_q, done_q, ld_run_q, ld_byte_q, ld_addr_q, ld_copy_q, ld_count_q} == '0
          && fht_state_q == FhtIdle && {fht_level_q, fht_count_q, sum_full_q} == '0
          && {lane0_q, lane1_q, sym_valid_q, sym0_q, sym1_q, sym_count_q} == '0);

  /* verilator lint_on SYNCASYNCNET */

  // an enabled request bus without its chip select is all zero
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_rm_en_i && !seq_rm_clear_i && !rm_acc0_rd_o.cs |-> rm_acc0_rd_o == '0 && rm_acc1_rd_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_rm_en_i && !seq_rm_clear_i && !rm_acc0_wr_o.cs |-> rm_acc0_wr_o == '0 && rm_acc1_wr_o == '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dpk_rm dpk_rm_chk u_rm_chk (.*);
