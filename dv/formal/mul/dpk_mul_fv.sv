module dpk_mul_fv
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
#(
    parameter int unsigned ConvLatency = 2,
    parameter int unsigned N = 300,
    parameter int unsigned WeightMax = 3,
    parameter int unsigned LanesLog2Max = 2,
    parameter int unsigned Hiding = 0,
    parameter int unsigned T1 = 0,
    parameter int unsigned Jitter = 0,
    parameter int unsigned Steady = 0
) (
    input logic                        clk_i,
    input logic                        en_in,
    input logic                        clear_in,
    input logic                        start_in,
    input dpk_mul_cmd_t                cmd_in,
    input logic         [   LaneW-1:0] lanes_in,
    input logic         [RandMulW-1:0] rand_in,
    input logic                        valid_in,
    input logic         [      NW-1:0] conv_value_in,
    input logic         [   CoefW-1:0] coef0_rdata_in,
    input logic         [   CoefW-1:0] coef1_rdata_in,
    input logic         [   WordW-1:0] dense_rdata_in,
    input logic         [   WordW-1:0] acc0_rdata_in,
    input logic         [   WordW-1:0] acc1_rdata_in
);

  // reset for the first two cycles, lane count taken during reset. The proof starts from
  // the declared value of the reset counter, which only the formal tools honour.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] reset_count = 2'd0;
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */
  logic rst_ni;
  logic [LaneW-1:0] lanes_q;

  assign rst_ni = (reset_count == 2'd2);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_count <= reset_count + 2'd1;
      lanes_q <= lanes_in;
    end
  end

  // a steady run keeps the unit enabled and the randomness valid and never clears, which shortens
  // the bounded proofs of the hidden sweeps; stalls and clears hold or restart a sweep whole
  always @(*) begin
    if (Steady != 0 && rst_ni) begin
      assume (en_in);
      assume (valid_in);
      assume (!clear_in);
    end
  end

  // a nonzero T1 fixes the hiding start and jitter of every chunk
  always @(*) begin
    if (T1 != 0 && u_dut.u_ctrl.tj_take) begin
      assume (rand_in[RandMulMaskW+:StepW] == StepW'(T1));
      assume (rand_in[RandMulMaskW+StepW+:JitterW] == JitterW'(Jitter));
    end
  end

  always @(*) begin
    assume (lanes_q <= LaneW'(LanesLog2Max));
    assume (cmd_in.weight >= 8'd1 && cmd_in.weight <= 8'(WeightMax));
    assume (conv_value_in < NW'(N));
  end

  dpk_param_t param;
  always_comb begin
    param = '0;
    param.n = NW'(N);
    param.lanes_log2 = lanes_q;
    param.hiding = (Hiding != 0);
  end

  // conversion stand-in with a short fixed latency and any result below n
  dpk_submodn_req_t submodn_req;
  dpk_submodn_rsp_t submodn_rsp;
  logic [RandMulAuxW-1:0] submodn_rand;
  logic stall;
  logic [ConvLatency-1:0] conv_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_valid_q <= '0;
    end else if (en_in && clear_in) begin
      conv_valid_q <= '0;
    end else if (!stall) begin
      conv_valid_q <= {conv_valid_q[ConvLatency-2:0], submodn_req.valid};
    end
  end

  assign submodn_rsp = '{valid: conv_valid_q[ConvLatency-1], sa0: conv_value_in};

  dpk_dense_req_t dense_req[MaxLanes];
  logic [WordW-1:0] dense_rdata[MaxLanes];
  dpk_coef_req_t coef0_req, coef1_req;
  dpk_acc_rd_req_t acc0_rd, acc1_rd;
  dpk_acc_wr_req_t acc0_wr, acc1_wr;
  logic done, draw, boundary;

  for (genvar r = 0; r < MaxLanes; r++) begin : g_rdata
    assign dense_rdata[r] = dense_rdata_in;
  end

  dpk_mul u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .seq_mul_en_i           (en_in),
      .seq_mul_clear_i        (clear_in),
      .seq_mul_start_i        (start_in),
      .seq_mul_cmd_i          (cmd_in),
      .seq_all_param_i        (param),
      .mul_seq_done_o         (done),
      .mul_coef0_req_o        (coef0_req),
      .mul_coef1_req_o        (coef1_req),
      .coef0_mul_rdata_i      (coef0_rdata_in),
      .coef1_mul_rdata_i      (coef1_rdata_in),
      .mul_dense_req_o        (dense_req),
      .dense_mul_rdata_i      (dense_rdata),
      .mul_acc0_rd_o          (acc0_rd),
      .mul_acc0_wr_o          (acc0_wr),
      .acc0_mul_rdata_i       (acc0_rdata_in),
      .mul_acc1_rd_o          (acc1_rd),
      .mul_acc1_wr_o          (acc1_wr),
      .acc1_mul_rdata_i       (acc1_rdata_in),
      .mul_conv_submodn_o     (submodn_req),
      .mul_conv_submodn_rand_o(submodn_rand),
      .mul_conv_stall_o       (stall),
      .conv_mul_submodn_i     (submodn_rsp),
      .prng_mul_rand_i        (rand_in),
      .prng_mul_valid_i       (valid_in),
      .mul_prng_draw_o        (draw),
      .mul_prng_boundary_o    (boundary),
      .seq_mul_lane_gate_i    ('1)
  );

  // the sweep checker sees the unit from inside
  dpk_mul_sweep_fv u_sweep (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .seq_mul_en_i(en_in),
      .seq_mul_clear_i(clear_in),
      .mul_dense_req_o(dense_req),
      .acc_rd_cs(acc0_rd.cs),
      .acc_rd_addr(acc0_rd.addr),
      .acc0_wr_cs(acc0_wr.cs),
      .acc0_wr_addr(acc0_wr.addr),
      .acc1_wr_cs(acc1_wr.cs),
      .acc1_wr_addr(acc1_wr.addr),
      .ctrl_lane(u_dut.ctrl_lane),
      .ctrl_m(u_dut.ctrl_m),
      .ctrl_setup(u_dut.ctrl_setup),
      .ctrl_first(u_dut.ctrl_first),
      .ctrl_sweep_end(u_dut.ctrl_sweep_end),
      .hidden(u_dut.u_ctrl.hide_q),
      .seg_len(u_dut.u_ctrl.seg_len_q),
      .read_seg(u_dut.ctrl_rd.read_seg),
      .acc_rd_seg(u_dut.u_ctrl.tok_q[4].seg),
      .acc_wr_seg(u_dut.u_ctrl.tok_q[5].seg),
      .lane_dummy({
        u_dut.g_lane[3].u_branch.entry_q.dummy,
        u_dut.g_lane[2].u_branch.entry_q.dummy,
        u_dut.g_lane[1].u_branch.entry_q.dummy,
        u_dut.g_lane[0].u_branch.entry_q.dummy
      })
  );

  // the read port of share 1 follows share 0
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (acc1_rd == acc0_rd);
      assert (u_dut.u_wr1.rot_q == u_dut.u_wr0.rot_q);
      assert (u_dut.u_wr1.addr_q == u_dut.u_wr0.addr_q);
      assert (u_dut.u_wr1.write_addr_q == u_dut.u_wr0.write_addr_q);
    end
  end

  // job constants and every held share stay in range, which the sweep rule builds on
  localparam int unsigned M = (N + WordW - 1) / WordW;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_dut.u_ctrl.m_q == WordCountW'(M) || u_dut.u_ctrl.m_q == '0);
      assert (u_dut.u_ctrl.n_q == NW'(N) || u_dut.u_ctrl.n_q == '0);
      if (u_dut.u_ctrl.state_q != '0) begin
        assert (u_dut.u_ctrl.m_q == WordCountW'(M));
        assert (u_dut.u_ctrl.n_q == NW'(N));
      end
      assert (u_dut.u_prep.rot_q < NW'(N));
      assert (u_dut.u_wr0.rot_q < NW'(N));
      assert (u_dut.u_wr1.rot_q < NW'(N));
      assert (u_dut.u_prep.result_q < NW'(N));
      assert (u_dut.u_prep.entry[0].rot < NW'(N));
      assert (u_dut.u_prep.entry[1].rot < NW'(N));
      assert (u_dut.u_prep.entry[2].rot < NW'(N));
      assert (u_dut.u_prep.entry[3].rot < NW'(N));
      assert (u_dut.g_lane[0].u_branch.entry_q.rot < NW'(N));
      assert (u_dut.g_lane[1].u_branch.entry_q.rot < NW'(N));
      assert (u_dut.g_lane[2].u_branch.entry_q.rot < NW'(N));
      assert (u_dut.g_lane[3].u_branch.entry_q.rot < NW'(N));
    end
  end


  // step-by-step form of the sweep rule, which makes it inductive: during a sweep the token
  // stream, the address registers and the checker's counts all follow from the tokens issued
  localparam int unsigned Ports = MaxLanes + 2;
  localparam logic [2:0] StateSweep = 3'd4;

  function automatic logic [StepW-1:0] mod_m(input logic [StepW+1:0] value);
    logic [StepW+1:0] v;
    v = value;
    if (v >= (StepW + 2)'(M)) v = v - (StepW + 2)'(M);
    if (v >= (StepW + 2)'(M)) v = v - (StepW + 2)'(M);
    return StepW'(v);
  endfunction

  logic sweeping;
  logic [StepW-1:0] m_words;
  logic [1:0][StepW-1:0] issued;
  logic [1:0][StepW-1:0] seg_start;
  logic [1:0][StepW-1:0] seg_len;
  logic [1:0][StepW-1:0] seg_total;
  logic [1:0][StepW-1:0] wr_start;
  logic [StepW-1:0] acc_base;
  logic [5:1][1:0][StepW-1:0] behind;
  logic [1:0][StepW-1:0] extracted;
  logic [1:0][StepW-1:0] written;
  logic [MaxLanes-1:0][StepW-1:0] lane_base;

  assign sweeping = (u_dut.u_ctrl.state_q == StateSweep);
  assign m_words  = StepW'(M);
  assign acc_base = StepW'(u_dut.u_wr0.rot_q[NW-1:BitW]);
  for (genvar x = 0; x < 2; x++) begin : g_seg
    assign issued[x] = u_dut.u_ctrl.issued_q[x];
    assign seg_start[x] = StepW'(u_dut.u_ctrl.seg_start_q[x]);
    assign seg_len[x] = u_dut.u_ctrl.seg_len_q[x];
    assign seg_total[x] = u_dut.u_ctrl.seg_total_q[x];
    assign wr_start[x] = StepW'(u_dut.u_ctrl.wr_start_q[x]);
  end
  assign lane_base[0] = StepW'(u_dut.g_lane[0].u_branch.start_bit_q[NW-1:BitW]);
  assign lane_base[1] = StepW'(u_dut.g_lane[1].u_branch.start_bit_q[NW-1:BitW]);
  assign lane_base[2] = StepW'(u_dut.g_lane[2].u_branch.start_bit_q[NW-1:BitW]);
  assign lane_base[3] = StepW'(u_dut.g_lane[3].u_branch.start_bit_q[NW-1:BitW]);

  // tokens of each segment still in the first k pipeline stages
  always_comb begin
    for (int x = 0; x < 2; x++) begin
      logic [StepW-1:0] seen;
      seen = '0;
      for (int k = 1; k <= 5; k++) begin
        if (u_dut.u_ctrl.tok_q[k].kind != TokVoid && u_dut.u_ctrl.tok_q[k].seg == x) begin
          seen = seen + StepW'(1);
        end
        behind[k][x] = seen;
      end
      extracted[x] = (issued[x] >= behind[4][x] + StepW'(4)) ? issued[x] - behind[4][x] - StepW'(4)
                   : '0;
      written[x] = (issued[x] >= behind[5][x] + StepW'(4)) ? issued[x] - behind[5][x] - StepW'(4)
                 : '0;
    end
  end

  localparam logic [2:0] StateLoad = 3'd2;
  localparam logic [2:0] StateSetup = 3'd3;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (seg_len[0] <= m_words && seg_len[1] <= m_words);
      assert (seg_len[0] + seg_len[1] == m_words || seg_len == '0);
      assert (u_dut.g_lane[0].u_branch.start_bit_q < NW'(N));
      assert (u_dut.g_lane[1].u_branch.start_bit_q < NW'(N));
      assert (u_dut.g_lane[2].u_branch.start_bit_q < NW'(N));
      assert (u_dut.g_lane[3].u_branch.start_bit_q < NW'(N));
      if (u_dut.u_ctrl.state_q != '0) begin
        assert (u_dut.u_ctrl.hide_q == ((Hiding != 0) && (M >= HidingMinM)));
      end else begin
        assert (!u_dut.u_ctrl.hide_q || (Hiding != 0));
      end
      if (u_dut.u_ctrl.tj_valid_q) begin
        assert (u_dut.u_ctrl.hide_q);
        assert (u_dut.u_ctrl.t1_q != '0 && StepW'(u_dut.u_ctrl.t1_q) < m_words);
        assert (u_dut.u_ctrl.len_a_q >= (m_words >> 1)
                && u_dut.u_ctrl.len_a_q <= (m_words >> 1) + StepW'(7));
      end
      if (u_dut.u_ctrl.state_q == StateLoad && u_dut.u_ctrl.hide_q)
        assert (u_dut.u_ctrl.tj_valid_q);
      if (u_dut.u_ctrl.state_q == StateSetup) begin
        assert (seg_len[0] <= m_words && seg_len[1] <= m_words);
        assert (seg_len[0] + seg_len[1] == m_words);
        assert (seg_total[0] == seg_len[0] + StepW'(HeadTokens));
        if (u_dut.u_ctrl.hide_q) begin
          assert (seg_len[1] != '0 && seg_len[0] != '0);
          assert (seg_start[1] == mod_m((StepW + 2)'(seg_start[0]) + (StepW + 2)'(seg_len[0])));
          assert (seg_total[1] == seg_len[1] + StepW'(HeadTokens));
        end else begin
          assert (seg_start == '0 && seg_len[1] == '0 && seg_total[1] == '0 && wr_start[1] == '0);
        end
        for (int x = 0; x < 2; x++) begin
          assert (seg_start[x] < m_words);
          if (x == 0 || u_dut.u_ctrl.hide_q) begin
            assert (wr_start[x] == mod_m((StepW + 2)'(seg_start[x]) + (StepW + 2)'(1)));
          end
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && sweeping) begin
      // segments
      assert (seg_len[0] <= m_words && seg_len[1] <= m_words);
      assert (seg_len[0] + seg_len[1] == m_words);
      if (u_dut.u_ctrl.hide_q) begin
        assert (seg_len[1] != '0 && seg_len[0] != '0);
        assert (seg_start[1] == mod_m((StepW + 2)'(seg_start[0]) + (StepW + 2)'(seg_len[0])));
        assert (seg_total[1] == seg_len[1] + StepW'(HeadTokens));
      end else begin
        assert (seg_start == '0 && seg_len[1] == '0 && seg_total[1] == '0 && wr_start[1] == '0);
      end
      assert (seg_total[0] == seg_len[0] + StepW'(HeadTokens));
      for (int x = 0; x < 2; x++) begin
        assert (seg_start[x] < m_words);
        assert (issued[x] <= seg_total[x]);
        assert (StepW'(u_dut.u_ctrl.pos_q[x]) == mod_m(
            (StepW + 2)'(seg_start[x]) + (StepW + 2)'(issued[x])
        ));
        if (x == 0 || u_dut.u_ctrl.hide_q) begin
          assert (wr_start[x] == mod_m((StepW + 2)'(seg_start[x]) + (StepW + 2)'(1)));
        end
      end
      assert (u_dut.u_ctrl.drain_q < 3'(SweepDrain));
      if (u_dut.u_ctrl.drain_q != '0) begin
        assert (issued == seg_total);
        for (int k = 1; k <= 4; k++) begin
          if (k <= int'(u_dut.u_ctrl.drain_q)) assert (u_dut.u_ctrl.tok_q[k] == '0);
        end
      end

      // tokens in flight
      for (int k = 1; k <= 5; k++) begin
        if (u_dut.u_ctrl.tok_q[k].kind != TokVoid) begin
          logic [StepW-1:0] index;
          logic [StepW-1:0] len;
          logic x;
          x   = u_dut.u_ctrl.tok_q[k].seg;
          len = seg_len[x];
          assert (issued[x] >= behind[k][x]);
          index = issued[x] - behind[k][x];
          assert (index < seg_total[x]);
          assert (StepW'(u_dut.u_ctrl.tok_q[k].rpos) == mod_m(
              (StepW + 2)'(seg_start[x]) + (StepW + 2)'(index)
          ));
          assert (StepW'(u_dut.u_ctrl.tok_q[k].bpos) == mod_m(
              (StepW + 2)'(seg_start[x]) + (StepW + 2)'(index) + (StepW + 2)'(M) - (StepW + 2)'(2)
          ));
          assert (u_dut.u_ctrl.tok_q[k].kind == ((index < len) ? TokRead
                  : (index < len + StepW'(2)) ? TokRHead : TokWHead));
          assert (u_dut.u_ctrl.tok_q[k].extract == ((index >= StepW'(2)) && (index < len + StepW'(2))));
          assert (u_dut.u_ctrl.tok_q[k].write == (index >= StepW'(4)));
        end else begin
          assert (u_dut.u_ctrl.tok_q[k] == '0);
        end
      end

      // read addresses and read counts of every lane in use
      for (int r = 0; r < MaxLanes; r++) begin
        logic in_use;
        in_use = u_dut.ctrl_lane[r] && !u_sweep.lane_dummy[r];
        assert (lane_base[r] < m_words);
        for (int x = 0; x < 2; x++) begin
          logic [StepW-1:0] reads;
          reads = (issued[x] < seg_len[x]) ? issued[x] : seg_len[x];
          if (in_use) begin
            assert (u_sweep.count_q[r][x] == reads);
            if (reads != '0) begin
              assert (StepW'(u_sweep.first_q[r][x]) ==
                      mod_m((StepW + 2)'(lane_base[r]) + (StepW + 2)'(seg_start[x])));
            end
          end else begin
            assert (u_sweep.count_q[r][x] == '0);
          end
        end
      end
      if (u_dut.ctrl_lane[0] && !u_sweep.lane_dummy[0]) begin
        assert (StepW'(u_dut.g_lane[0].u_branch.read_addr_q[0]) == mod_m((StepW + 2)'(lane_base[0])
                + (StepW + 2)'(seg_start[0]) + (StepW + 2)'((issued[0] < seg_len[0]) ? issued[0]
                : seg_len[0])));
      end
      if (u_dut.ctrl_lane[0] && !u_sweep.lane_dummy[0]) begin
        assert (StepW'(u_dut.g_lane[0].u_branch.read_addr_q[1]) == mod_m((StepW + 2)'(lane_base[0])
                + (StepW + 2)'(seg_start[1]) + (StepW + 2)'((issued[1] < seg_len[1]) ? issued[1]
                : seg_len[1])));
      end
      if (u_dut.ctrl_lane[1] && !u_sweep.lane_dummy[1]) begin
        assert (StepW'(u_dut.g_lane[1].u_branch.read_addr_q[0]) == mod_m((StepW + 2)'(lane_base[1])
                + (StepW + 2)'(seg_start[0]) + (StepW + 2)'((issued[0] < seg_len[0]) ? issued[0]
                : seg_len[0])));
      end
      if (u_dut.ctrl_lane[1] && !u_sweep.lane_dummy[1]) begin
        assert (StepW'(u_dut.g_lane[1].u_branch.read_addr_q[1]) == mod_m((StepW + 2)'(lane_base[1])
                + (StepW + 2)'(seg_start[1]) + (StepW + 2)'((issued[1] < seg_len[1]) ? issued[1]
                : seg_len[1])));
      end
      if (u_dut.ctrl_lane[2] && !u_sweep.lane_dummy[2]) begin
        assert (StepW'(u_dut.g_lane[2].u_branch.read_addr_q[0]) == mod_m((StepW + 2)'(lane_base[2])
                + (StepW + 2)'(seg_start[0]) + (StepW + 2)'((issued[0] < seg_len[0]) ? issued[0]
                : seg_len[0])));
      end
      if (u_dut.ctrl_lane[2] && !u_sweep.lane_dummy[2]) begin
        assert (StepW'(u_dut.g_lane[2].u_branch.read_addr_q[1]) == mod_m((StepW + 2)'(lane_base[2])
                + (StepW + 2)'(seg_start[1]) + (StepW + 2)'((issued[1] < seg_len[1]) ? issued[1]
                : seg_len[1])));
      end
      if (u_dut.ctrl_lane[3] && !u_sweep.lane_dummy[3]) begin
        assert (StepW'(u_dut.g_lane[3].u_branch.read_addr_q[0]) == mod_m((StepW + 2)'(lane_base[3])
                + (StepW + 2)'(seg_start[0]) + (StepW + 2)'((issued[0] < seg_len[0]) ? issued[0]
                : seg_len[0])));
      end
      if (u_dut.ctrl_lane[3] && !u_sweep.lane_dummy[3]) begin
        assert (StepW'(u_dut.g_lane[3].u_branch.read_addr_q[1]) == mod_m((StepW + 2)'(lane_base[3])
                + (StepW + 2)'(seg_start[1]) + (StepW + 2)'((issued[1] < seg_len[1]) ? issued[1]
                : seg_len[1])));
      end

      // accumulator addresses and counts
      assert (acc_base < m_words);
      for (int x = 0; x < 2; x++) begin
        if (x == 0 || u_dut.u_ctrl.hide_q) begin
          assert (StepW'(u_dut.u_wr0.addr_q[x]) == mod_m((StepW + 2)'(acc_base) + (StepW + 2)'(1)
                  + (StepW + 2)'(wr_start[x]) + (StepW + 2)'(extracted[x])));
        end
        assert (u_sweep.count_q[MaxLanes][x] == (u_dut.ctrl_first ? '0 : extracted[x]));
        assert (u_sweep.count_q[MaxLanes+1][x] == written[x]);
        if (extracted[x] != '0 && !u_dut.ctrl_first) begin
          assert (StepW'(u_sweep.first_q[MaxLanes][x]) ==
                  mod_m((StepW + 2)'(acc_base) + (StepW + 2)'(seg_start[x]) + (StepW + 2)'(2)));
        end
        if (written[x] != '0) begin
          assert (StepW'(u_sweep.first_q[MaxLanes+1][x]) ==
                  mod_m((StepW + 2)'(acc_base) + (StepW + 2)'(seg_start[x]) + (StepW + 2)'(2)));
        end
      end
      if (u_dut.u_ctrl.tok_q[5].write) begin
        assert (StepW'(u_dut.u_wr0.write_addr_q) ==
                mod_m((StepW + 2)'(acc_base) + (StepW + 2)'(u_dut.u_ctrl.tok_q[5].bpos)));
      end
    end
  end

  // the proof is not vacuous: sweeps of the requested kind end, the first one and a later one
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (u_dut.ctrl_sweep_end && u_dut.ctrl_first && (u_dut.u_ctrl.hide_q == (Hiding != 0)));
      cover (u_dut.ctrl_sweep_end && !u_dut.ctrl_first && (u_dut.u_ctrl.hide_q == (Hiding != 0)));
    end
  end

  // outputs the sweep proof does not look at
  logic unused_outputs;
  assign unused_outputs = ^{done, draw, boundary, submodn_rand, coef0_req, coef1_req, acc0_wr.wdata,
                            acc1_wr.wdata, submodn_req.share0, submodn_req.share1, submodn_req.sa1};

endmodule
