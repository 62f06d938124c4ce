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
    input logic                             rand_need,
    input logic                             lane_valid_q,
    input logic                             fht_valid0,
    input logic                             bool_valid,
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

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  // the decoder's window of a PRNG step holds every bit it draws
  if (RandUsedW > dpk_prng_pkg::RandRmW) begin : g_rand_width
    $error("dpk_rm_chk: %0d random bits a cycle, the window has %0d", RandUsedW,
           dpk_prng_pkg::RandRmW);
  end

  // randomness: an advancing cycle in which a gadget works on data takes one fresh draw, no other
  // cycle draws, and a cycle that needs randomness waits for it
  draw_needs_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rm_prng_draw_o |-> prng_rm_valid_i);

  draw_is_needed_advance_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rm_prng_draw_o == (adv && rand_need));

  no_advance_without_needed_rand_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adv && !prng_rm_valid_i |-> !rand_need);

  // an advancing cycle that needs randomness draws any offer, and without one the decoder holds
  logic dec_need;

  assign dec_need = seq_rm_en_i && !seq_rm_clear_i && !seq_rm_start_i && dec_busy_q && rand_need
      && !(sym_valid_q && !rs_rm_ready_i);

  draw_issue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_need && prng_rm_valid_i |-> rm_prng_draw_o);

  rand_stall_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_need && !prng_rm_valid_i |=> reset_seen_q || $stable(
      {dec_busy_q, ld_run_q, ld_byte_q, ld_addr_q, ld_copy_q, ld_count_q}
  ) && $stable(
      {fht_state_q, fht_level_q, fht_count_q, sum_full_q, lane0_q, lane1_q, sym_count_q}
  ));

  // each gadget bit is fed exactly while its gadget works on data: a conversion lane while it takes
  // a codeword bit, a skewed adder position while the operands that entered it i cycles before
  // pass, and a select while the pair it takes was issued MagW + 1 cycles before, each as the
  // gadget's own valid lines tell
  for (genvar k = 0; k < B2ARandW; k++) begin : g_b2a_gate
    b2a_gate_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_rand.gate[GadB2ALsb+k] == lane_valid_q);
  end

  for (genvar i = 0; i < ArithW; i++) begin : g_a2b_gate
    logic busy;
    if (i == 0) begin : g_in
      assign busy = fht_valid0;
    end else begin : g_line
      assign busy = u_a2b.u_valid.g_regs.stage_q[i-1][0];
    end

    a2b_gate_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_rand.gate[GadA2BLsb+i] == busy && u_rand.gate[GadA2BLsb+ArithW+i] == busy);
  end

  for (genvar i = 0; i < MagW; i++) begin : g_abs_gate
    logic busy;
    if (i == 0) begin : g_in
      assign busy = bool_valid;
    end else begin : g_line
      assign busy = u_abs.u_valid.g_regs.stage_q[i-1][0];
    end

    abs_gate_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_rand.gate[GadAbsLsb+i] == busy);
  end

  for (genvar t = 0; t < IdxW; t++) begin : g_cmp_gate
    localparam int unsigned Lsb = cmp_gadget_lsb(t);
    localparam int unsigned PickW = live_width(t);

    for (genvar i = 0; i < MagW; i++) begin : g_pos
      logic busy;
      if (i == 0) begin : g_in
        assign busy = g_level[t].u_cmp.issue;
      end else begin : g_line
        assign busy = g_level[t].u_cmp.u_valid.g_regs.stage_q[i-1][0];
      end

      cmp_add_gate_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          u_rand.gate[Lsb+i] == busy && u_rand.gate[Lsb+MagW+i] == busy);
    end

    cmp_pick_gate_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_rand.gate[Lsb+CmpAddRandW+:PickW] ==
        {PickW{g_level[t].u_cmp.u_valid.g_regs.stage_q[MagW][0]}});
  end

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
      rm_rs_sym0_o.valid && !rs_rm_ready_i && !seq_rm_clear_i |=> reset_seen_q || seq_rm_clear_i || !seq_rm_en_i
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_rm_en_i |=> reset_seen_q || $stable(
      {mode_q, dec_busy_q, done_q, ld_run_q, ld_byte_q, ld_addr_q, ld_copy_q, ld_count_q}
  ) && $stable(
      {fht_state_q, fht_level_q, fht_count_q, sum_full_q, lane0_q, lane1_q}
  ) && $stable(
      {sym_valid_q, sym0_q, sym1_q, sym_count_q}
  ));

  // a clear zeroes the control and every secret register
  zero_after_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_clear |=>
      reset_seen_q || {dec_busy_q, done_q, ld_run_q, ld_byte_q, ld_addr_q, ld_copy_q, ld_count_q} == '0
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

// every draw bit of the decoder feeds one gadget bit at most in a cycle, and a gadget bit is fed
// only through its gate
module dpk_rm_rand_chk
  import dpk_rm_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 en_i,
    input logic                 clear_i,
    input logic [RandUsedW-1:0] draw_i,
    input logic [ GadRandW-1:0] gate,
    input logic [ GadRandW-1:0] rand_o,
    input logic                 need_o
);

  int unsigned source[GadRandW];

  initial begin
    for (int unsigned j = 0; j < GadRandW; j++) begin
      source[j] = draw_source(j);
      if (source[j] >= RandUsedW) $error("dpk_rm_rand_chk: gadget bit %0d has no draw bit", j);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && en_i && !clear_i) begin
      int unsigned uses[RandUsedW];
      for (int unsigned k = 0; k < RandUsedW; k++) uses[k] = 0;
      for (int unsigned j = 0; j < GadRandW; j++) if (gate[j]) uses[source[j]]++;
      for (int unsigned k = 0; k < RandUsedW; k++) begin
        one_gadget_per_draw_bit_a :
        assert (uses[k] <= 1)
        else $error("dpk_rm_rand_chk: draw bit %0d feeds %0d gadget bits", k, uses[k]);
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  gated_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rand_o & ~gate) == '0);

  need_is_any_gate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) need_o == (gate != '0));

  /* verilator lint_on SYNCASYNCNET */

  logic unused_draw;
  assign unused_draw = ^draw_i;

endmodule

bind dpk_rm_rand dpk_rm_rand_chk u_rand_chk (.*);
