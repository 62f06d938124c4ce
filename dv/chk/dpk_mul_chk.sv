module dpk_mul_chk
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              seq_mul_en_i,
    input logic                              seq_mul_clear_i,
    input logic                              mul_seq_done_o,
    input logic                              prng_mul_valid_i,
    input logic                              mul_prng_draw_o,
    input logic                              mul_prng_boundary_o,
    input logic                              mul_conv_stall_o,
    input dpk_submodn_req_t                  mul_conv_submodn_o,
    input logic                              conv_result_valid,
    input dpk_coef_req_t                     mul_coef0_req_o,
    input dpk_coef_req_t                     mul_coef1_req_o,
    input dpk_dense_req_t                    mul_dense_req_o    [MaxLanes],
    input dpk_acc_rd_req_t                   mul_acc0_rd_o,
    input logic                              acc0_wr_cs,
    input logic             [  AccAddrW-1:0] acc0_wr_addr,
    input dpk_acc_rd_req_t                   mul_acc1_rd_o,
    input logic                              acc1_wr_cs,
    input logic             [  AccAddrW-1:0] acc1_wr_addr,
    input logic             [  MaxLanes-1:0] ctrl_lane,
    input logic             [        NW-1:0] ctrl_n,
    input logic             [WordCountW-1:0] ctrl_m,
    input logic                              ctrl_sweep_end,
    input logic                              ctrl_advance,
    input logic                              ctrl_setup,
    input logic                              ctrl_first,
    input logic             [  MaxLanes-1:0] lane_dummy,
    input logic                              prep_expects_result,
    input dpk_submodn_rsp_t                  conv_result,
    input logic             [MaxLanes-1:0][NW-1:0] stage_rot,
    input logic             [MaxLanes-1:0][NW-1:0] stage_pos,
    input logic             [         255:0] state_digest,
    input logic                              rand_run,
    input logic                              rand_need,
    input logic [3+SelBufW+SelCountW+(MaskWords+2)*WordW+NW-1:0] rand_frozen,
    input logic [3*StepW+2*PosW+3-1:0] sweep_frozen
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  logic any_cs;
  logic sweep_end;
  logic [AccDepth-1:0] all_words;
  logic [MaxLanes-1:0][DenseDepth-1:0] dense_seen_q;
  logic [AccDepth-1:0] acc_read_seen_q;
  logic [AccDepth-1:0] acc0_write_seen_q;
  logic [AccDepth-1:0] acc1_write_seen_q;
  logic [AccAddrW-1:0] last_read_q;

  always_comb begin
    any_cs = mul_coef0_req_o.cs || mul_coef1_req_o.cs || mul_acc0_rd_o.cs || acc0_wr_cs
           || mul_acc1_rd_o.cs || acc1_wr_cs;
    for (int r = 0; r < MaxLanes; r++) any_cs = any_cs || mul_dense_req_o[r].cs;
  end

  assign sweep_end = ctrl_sweep_end;
  assign all_words = (AccDepth'(1) << ctrl_m) - AccDepth'(1);

  // enable low: nothing moves and no ram is selected
  a_en_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !seq_mul_en_i |-> !any_cs && !mul_prng_draw_o && !mul_seq_done_o && !mul_prng_boundary_o
                      && !mul_conv_submodn_o.valid);
  a_en_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_mul_en_i |=> reset_seen_q || $stable(state_digest));

  // randomness and conversion handshakes
  a_draw_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mul_prng_draw_o |-> prng_mul_valid_i && seq_mul_en_i);
  a_draw_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rand_need && prng_mul_valid_i |-> mul_prng_draw_o);
  a_rand_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rand_run && !prng_mul_valid_i |=> reset_seen_q || $stable(rand_frozen) && !mul_seq_done_o);
  a_rand_stall_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rand_run && !prng_mul_valid_i && !ctrl_setup |=> reset_seen_q || $stable(sweep_frozen));
  a_advance_draw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_advance |-> mul_prng_draw_o);
  a_req_not_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mul_conv_submodn_o.valid |-> !mul_conv_stall_o);
  a_req_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mul_conv_submodn_o.valid |=> reset_seen_q || !mul_conv_submodn_o.valid);
  a_req_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mul_conv_submodn_o.valid |-> mul_conv_submodn_o.sa1 < ctrl_n);
  a_req_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !mul_conv_submodn_o.valid |-> (mul_conv_submodn_o.share0 == '0)
                                  && (mul_conv_submodn_o.share1 == '0));
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conv_result_valid && !mul_conv_stall_o && !seq_mul_clear_i |-> prep_expects_result);
  a_coef_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_coef0_req_o == mul_coef1_req_o);
  a_coef_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mul_coef0_req_o.we);
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_seq_done_o |=> reset_seen_q || !mul_seq_done_o);

  // unused lanes and dummy entries leave their dense ram unselected
  for (genvar r = 0; r < MaxLanes; r++) begin : g_lane
    a_lane_dark :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ctrl_lane[r] || lane_dummy[r] |-> !mul_dense_req_o[r].cs);
    a_dense_read_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !mul_dense_req_o[r].we);
  end

  // every sweep visits each word exactly once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dense_seen_q <= '0;
      acc_read_seen_q <= '0;
      acc0_write_seen_q <= '0;
      acc1_write_seen_q <= '0;
      last_read_q <= '0;
    end else if (seq_mul_en_i && (ctrl_setup || seq_mul_clear_i)) begin
      dense_seen_q <= '0;
      acc_read_seen_q <= '0;
      acc0_write_seen_q <= '0;
      acc1_write_seen_q <= '0;
    end else begin
      for (int r = 0; r < MaxLanes; r++) begin
        if (mul_dense_req_o[r].cs) dense_seen_q[r][mul_dense_req_o[r].addr] <= 1'b1;
      end
      if (mul_acc0_rd_o.cs) begin
        acc_read_seen_q[mul_acc0_rd_o.addr] <= 1'b1;
        last_read_q <= mul_acc0_rd_o.addr;
      end
      if (acc0_wr_cs) acc0_write_seen_q[acc0_wr_addr] <= 1'b1;
      if (acc1_wr_cs) acc1_write_seen_q[acc1_wr_addr] <= 1'b1;
    end
  end

  for (genvar r = 0; r < MaxLanes; r++) begin : g_visit
    a_dense_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_dense_req_o[r].cs |-> (StepW'(mul_dense_req_o[r].addr) < StepW'(ctrl_m))
                                && !dense_seen_q[r][mul_dense_req_o[r].addr]);
    a_dense_all :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_end && ctrl_lane[r] && !lane_dummy[r] |-> dense_seen_q[r] == all_words);
  end

  // a sweep makes exactly m accesses on every port in use, in any order when hidden
  localparam int unsigned Ports = MaxLanes + 2;

  logic [Ports-1:0] access;
  logic [Ports-1:0][StepW-1:0] count_q;
  logic [Ports-1:0] counted;

  always_comb begin
    for (int r = 0; r < MaxLanes; r++) begin
      access[r]  = mul_dense_req_o[r].cs;
      counted[r] = ctrl_lane[r] && !lane_dummy[r];
    end
    access[MaxLanes] = mul_acc0_rd_o.cs;
    counted[MaxLanes] = !ctrl_first;
    access[MaxLanes+1] = acc0_wr_cs;
    counted[MaxLanes+1] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (seq_mul_en_i && (ctrl_setup || seq_mul_clear_i)) begin
      count_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (access[p]) count_q[p] <= count_q[p] + StepW'(1);
      end
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_count
    a_sweep_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_end |-> count_q[p] + StepW'(access[p]) == (counted[p] ? StepW'(ctrl_m) : '0));
  end

  a_acc_shares_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mul_acc0_rd_o == mul_acc1_rd_o) && (acc0_wr_cs == acc1_wr_cs)
    && (acc0_wr_addr == acc1_wr_addr));
  a_acc_read_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mul_acc0_rd_o.cs |-> (StepW'(mul_acc0_rd_o.addr) < StepW'(ctrl_m))
                         && !acc_read_seen_q[mul_acc0_rd_o.addr] && !ctrl_first);
  a_acc_write_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc0_wr_cs |-> (StepW'(acc0_wr_addr) < StepW'(ctrl_m))
                         && !acc0_write_seen_q[acc0_wr_addr]
                         && !acc1_write_seen_q[acc1_wr_addr]);
  a_acc_read_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc0_wr_cs && !ctrl_first |-> acc_read_seen_q[acc0_wr_addr]
                                        && (last_read_q == acc0_wr_addr));
  a_acc_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_end |=> reset_seen_q || (acc0_write_seen_q == all_words) && (acc1_write_seen_q == all_words)
                  && (ctrl_first || acc_read_seen_q == all_words));

  // arithmetic shares of one chunk all carry the same s_A^(1), so no register or bus goes from one
  // of them to another: the result bus and the staging registers return to zero between values
  a_result_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !conv_result.valid |-> conv_result.sa0 == '0);
  a_result_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conv_result.valid && !mul_conv_stall_o |=> reset_seen_q || !conv_result.valid && (conv_result.sa0 == '0));

  for (genvar r = 0; r < MaxLanes; r++) begin : g_stage
    a_stage_rot_from_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(stage_rot[r]) != '0 && stage_rot[r] != $past(stage_rot[r]) |-> stage_rot[r] == '0);
    a_stage_pos_from_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(stage_pos[r]) != '0 && stage_pos[r] != $past(stage_pos[r]) |-> stage_pos[r] == '0);
  end

endmodule
