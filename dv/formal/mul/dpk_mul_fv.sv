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
    parameter int unsigned Jitter = 0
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
      .mul_prng_boundary_o    (boundary)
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
      .lane_dummy({
        u_dut.g_lane[3].u_branch.entry_q.dummy,
        u_dut.g_lane[2].u_branch.entry_q.dummy,
        u_dut.g_lane[1].u_branch.entry_q.dummy,
        u_dut.g_lane[0].u_branch.entry_q.dummy
      })
  );

  // the read port of share 1 follows share 0
  always @(posedge clk_i) begin
    if (rst_ni) assert (acc1_rd == acc0_rd);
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
      assert (u_dut.u_prep.entry_q[0].rot < NW'(N));
      assert (u_dut.u_prep.entry_q[1].rot < NW'(N));
      assert (u_dut.u_prep.entry_q[2].rot < NW'(N));
      assert (u_dut.u_prep.entry_q[3].rot < NW'(N));
      assert (u_dut.g_lane[0].u_branch.entry_q.rot < NW'(N));
      assert (u_dut.g_lane[1].u_branch.entry_q.rot < NW'(N));
      assert (u_dut.g_lane[2].u_branch.entry_q.rot < NW'(N));
      assert (u_dut.g_lane[3].u_branch.entry_q.rot < NW'(N));
    end
  end

  // outputs the sweep proof does not look at
  logic unused_outputs;
  assign unused_outputs = ^{done, draw, boundary, submodn_rand, coef0_req, coef1_req, acc0_wr.wdata,
                            acc1_wr.wdata, submodn_req.share0, submodn_req.share1, submodn_req.sa1};

endmodule
