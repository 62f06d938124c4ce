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
    input logic                              mul_prng_want_o,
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
  a_want_need :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_prng_want_o == rand_need);
  a_draw_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mul_prng_draw_o == (mul_prng_want_o && prng_mul_valid_i));
  // an unmet want draws the offer of the next cycle, unless the clear ends the job
  a_want_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mul_prng_want_o && !seq_mul_clear_i && !prng_mul_valid_i |=> reset_seen_q || !seq_mul_en_i
                                                               || !prng_mul_valid_i || mul_prng_draw_o);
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

// the sweep rule of the formal proof: on every port in use each segment runs over consecutive
// words mod m from its first one, and the second segment starts where the first ends
module dpk_mul_sweep_chk
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       seq_mul_en_i,
    input logic                                       seq_mul_clear_i,
    input dpk_dense_req_t                             mul_dense_req_o[MaxLanes],
    input logic                                       acc_rd_cs,
    input logic           [  AccAddrW-1:0]            acc_rd_addr,
    input logic                                       acc0_wr_cs,
    input logic           [  AccAddrW-1:0]            acc0_wr_addr,
    input logic           [  MaxLanes-1:0]            ctrl_lane,
    input logic           [WordCountW-1:0]            ctrl_m,
    input logic                                       ctrl_setup,
    input logic                                       ctrl_first,
    input logic                                       ctrl_sweep_end,
    input logic                                       hidden,
    input logic           [  MaxLanes-1:0]            lane_dummy,
    input logic           [           1:0][StepW-1:0] seg_len,
    input logic                                       read_seg,
    input logic                                       acc_rd_seg,
    input logic                                       acc_wr_seg,
    input logic           [           1:0][   NW-1:0] wr_rot,
    input logic           [           1:0][AccAddrW-1:0] wr_write_addr,
    input logic           [           1:0][1:0][AccAddrW-1:0] wr_addr
);

  localparam int unsigned Ports = MaxLanes + 2;

  function automatic logic [StepW-1:0] add_mod(input logic [StepW-1:0] a, input logic [StepW-1:0] b,
                                               input logic [WordCountW-1:0] m);
    logic [StepW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= (StepW + 1)'(m)) ? StepW'(sum - (StepW + 1)'(m)) : StepW'(sum);
  endfunction

  logic [Ports-1:0] access, seg, in_use, order_ok, end_ok;
  logic [Ports-1:0][AccAddrW-1:0] addr;
  logic [Ports-1:0][1:0][StepW-1:0] count_q;
  logic [Ports-1:0][1:0][AccAddrW-1:0] first_q, first_now;

  always_comb begin
    for (int r = 0; r < MaxLanes; r++) begin
      access[r] = mul_dense_req_o[r].cs;
      addr[r] = AccAddrW'(mul_dense_req_o[r].addr);
      in_use[r] = ctrl_lane[r] && !lane_dummy[r];
      seg[r] = read_seg;
    end
    access[MaxLanes] = acc_rd_cs;
    addr[MaxLanes] = acc_rd_addr;
    in_use[MaxLanes] = !ctrl_first;
    seg[MaxLanes] = acc_rd_seg;
    access[MaxLanes+1] = acc0_wr_cs;
    addr[MaxLanes+1] = acc0_wr_addr;
    in_use[MaxLanes+1] = 1'b1;
    seg[MaxLanes+1] = acc_wr_seg;
  end

  // accesses and first word of each segment, counting an access made in this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      first_q <= '0;
    end else if (seq_mul_en_i && (ctrl_setup || seq_mul_clear_i)) begin
      count_q <= '0;
      first_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (access[p]) begin
          count_q[p][seg[p]] <= count_q[p][seg[p]] + StepW'(1);
          if (count_q[p][seg[p]] == '0) first_q[p][seg[p]] <= addr[p];
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int x = 0; x < 2; x++) begin
        first_now[p][x] = (count_q[p][x] == '0 && access[p] && (seg[p] == 1'(x))) ? addr[p]
                        : first_q[p][x];
      end
      order_ok[p] = !access[p] || (count_q[p][seg[p]] < seg_len[seg[p]]
          && (count_q[p][seg[p]] == '0 || StepW'(addr[p])
              == add_mod(StepW'(first_q[p][seg[p]]), count_q[p][seg[p]], ctrl_m)));
      end_ok[p] = 1'b1;
      for (int x = 0; x < 2; x++) begin
        if (count_q[p][x] + StepW'(access[p] && (seg[p] == 1'(x)))
            != (in_use[p] ? seg_len[x] : '0)) begin
          end_ok[p] = 1'b0;
        end
      end
      if (in_use[p] && seg_len[1] != '0
          && StepW'(first_now[p][1]) != add_mod(StepW'(first_now[p][0]), seg_len[0], ctrl_m)) begin
        end_ok[p] = 1'b0;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  sweep_segments_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hidden || seg_len[1] == '0)
      && ((StepW + 1)'(seg_len[0]) + (StepW + 1)'(seg_len[1]) == (StepW + 1)'(ctrl_m)
          || seg_len == '0));

  sweep_consecutive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok == '1);

  sweep_segments_meet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_sweep_end |-> end_ok == '1);

  acc_write_share1_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rot[1] == wr_rot[0] && wr_write_addr[1] == wr_write_addr[0] && wr_addr[1] == wr_addr[0]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

// job constants, rotations and segment registers, which the sweep rule of the proof builds on, and
// the control states that the randomness hold proof builds on
module dpk_mul_job_chk
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     hiding,
    input logic           [           2:0]          state_q,
    input logic           [        NW-1:0]          n_q,
    input logic           [WordCountW-1:0]          m_q,
    input logic                                     hide_q,
    input logic                                     tj_valid_q,
    input logic           [      PosW-1:0]          t1_q,
    input logic           [     StepW-1:0]          len_a_q,
    input logic           [           1:0][ PosW-1:0] seg_start_q,
    input logic           [           1:0][StepW-1:0] seg_len_q,
    input logic           [           1:0][StepW-1:0] seg_total_q,
    input logic           [           1:0][ PosW-1:0] wr_start_q,
    input logic           [           1:0][StepW-1:0] issued_q,
    input logic           [           1:0][ PosW-1:0] pos_q,
    input logic           [           2:0]          drain_q,
    input logic           [3*MaxLanes+3:0][NW-1:0] rot,
    input logic                                     seq_mul_en_i,
    input logic                                     seq_mul_clear_i,
    input logic                                     last_chunk,
    input logic                                     kick_q,
    input logic                                     aux_busy,
    input logic                                     issue,
    input logic           [           1:0]          elig_q,
    input logic           [           1:0]          elig_d
);

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateWait = 3'd1;
  localparam logic [2:0] StateLoad = 3'd2;
  localparam logic [2:0] StateSetup = 3'd3;
  localparam logic [2:0] StateSweep = 3'd4;
  localparam logic [2:0] StateBound = 3'd5;

  // a whole remainder, because a job of one word wraps at every token
  function automatic logic [StepW-1:0] mod_m(input logic [StepW+1:0] value,
                                             input logic [WordCountW-1:0] m);
    return (m == '0) ? StepW'(value) : StepW'(value % (StepW + 2)'(m));
  endfunction

  logic [StepW-1:0] m_words;
  logic rot_ok, segments_ok, starts_ok, walk_ok;

  assign m_words = StepW'(m_q);

  always_comb begin
    rot_ok = 1'b1;
    for (int k = 0; k < 3 * int'(MaxLanes) + 4; k++) begin
      if (rot[k] >= n_q) rot_ok = 1'b0;
    end
    segments_ok = seg_len_q[0] <= m_words && seg_len_q[1] <= m_words
        && seg_len_q[0] + seg_len_q[1] == m_words
        && seg_total_q[0] == seg_len_q[0] + StepW'(HeadTokens);
    if (hide_q) begin
      segments_ok &= seg_len_q[1] != '0 && seg_len_q[0] != '0
          && StepW'(seg_start_q[1]) == mod_m((StepW + 2)'(seg_start_q[0])
                                             + (StepW + 2)'(seg_len_q[0]), m_q)
          && seg_total_q[1] == seg_len_q[1] + StepW'(HeadTokens);
    end else begin
      segments_ok &= seg_start_q == '0 && seg_len_q[1] == '0 && seg_total_q[1] == '0
          && wr_start_q[1] == '0;
    end
    starts_ok = 1'b1;
    walk_ok = drain_q < 3'(SweepDrain) && (drain_q == '0 || issued_q == seg_total_q);
    for (int x = 0; x < 2; x++) begin
      if (StepW'(seg_start_q[x]) >= m_words) starts_ok = 1'b0;
      if ((x == 0 || hide_q) && StepW'(wr_start_q[x])
          != mod_m((StepW + 2)'(seg_start_q[x]) + (StepW + 2)'(1), m_q)) begin
        starts_ok = 1'b0;
      end
      if (issued_q[x] > seg_total_q[x]
          || StepW'(pos_q[x]) != mod_m((StepW + 2)'(seg_start_q[x]) + (StepW + 2)'(issued_q[x]),
                                       m_q)) begin
        walk_ok = 1'b0;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  job_constants_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != StateIdle |-> 32'(m_q) == (32'(n_q) + WordW - 1) / WordW
      && hide_q == (hiding && m_q >= WordCountW'(HidingMinM)));

  rotations_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StateIdle |-> rot_ok);

  hiding_draws_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!tj_valid_q || hide_q && t1_q != '0 && StepW'(t1_q) < m_words
       && len_a_q >= (m_words >> 1) && len_a_q <= (m_words >> 1) + StepW'(7))
      && (state_q != StateLoad || !hide_q || tj_valid_q));

  sweep_setup_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateSetup || state_q == StateSweep |-> segments_ok && starts_ok);

  sweep_walk_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StateSweep |-> walk_ok);

  // control states
  state_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != 3'd7);

  prep_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aux_busy |-> state_q == StateIdle || state_q == StateWait || state_q == StateBound
      || (state_q == StateSetup || state_q == StateSweep) && !last_chunk);

  kick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kick_q |-> state_q == StateWait || state_q == StateSetup && !last_chunk);

  // the lookahead matches the counters in every sweep cycle, also one that waits
  lookahead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateSweep && !(seq_mul_en_i && seq_mul_clear_i) && !issue |-> elig_q == elig_d);

  /* verilator lint_on SYNCASYNCNET */

endmodule
