module dpk_rs_draw_fv
  import dpk_pkg::*;
  import dpk_gf_pkg::*;
  import dpk_rs_pkg::*;
(
    input logic                        clk_i,
    input logic                        en_in,
    input logic                        clear_in,
    input logic                        start_in,
    input dpk_rs_cmd_t                 cmd_in,
    input dpk_param_t                  param_in,
    input dpk_sym_t                    rm_sym0_in,
    input dpk_sym_t                    rm_sym1_in,
    input logic                        rm_ready_in,
    input dpk_strm_t                   scratch_strm0_in,
    input dpk_strm_t                   scratch_strm1_in,
    input logic                        scratch_ready_in,
    input logic        [RandSampW-1:0] rand_in,
    input logic                        valid_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic done, rm_ready, scratch_ready, draw;
  dpk_sym_t sym0_out, sym1_out;
  dpk_strm_t scratch_strm0_out, scratch_strm1_out;

  dpk_rs u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .seq_rs_en_i       (en_in),
      .seq_rs_clear_i    (clear_in),
      .seq_rs_start_i    (start_in),
      .seq_rs_cmd_i      (cmd_in),
      .seq_all_param_i   (param_in),
      .rs_seq_done_o     (done),
      .rm_rs_sym0_i      (rm_sym0_in),
      .rm_rs_sym1_i      (rm_sym1_in),
      .rs_rm_ready_o     (rm_ready),
      .rs_rm_sym0_o      (sym0_out),
      .rs_rm_sym1_o      (sym1_out),
      .rm_rs_ready_i     (rm_ready_in),
      .scratch_rs_strm0_i(scratch_strm0_in),
      .scratch_rs_strm1_i(scratch_strm1_in),
      .rs_scratch_ready_o(scratch_ready),
      .rs_scratch_strm0_o(scratch_strm0_out),
      .rs_scratch_strm1_o(scratch_strm1_out),
      .scratch_rs_ready_i(scratch_ready_in),
      .prng_rs_rand_i    (rand_in),
      .prng_rs_valid_i   (valid_in),
      .rs_prng_draw_o    (draw)
  );

  // The masked steps of the checker need randomness. A wait holds the step position and every
  // register of the checker's list, with the multiplier lanes, their tags and the zero tests.
  typedef struct packed {
    dpk_rs_state_e                state;
    logic [SymIdxW-1:0]           idx;
    logic [CoefIdxW:0]            grp;
    logic [StepW-1:0]             step;
    logic [N1Max-1:0][GfW-1:0]    sym0;
    logic [N1Max-1:0][GfW-1:0]    sym1;
    logic [SynMax-1:0][GfW-1:0]   syn0;
    logic [SynMax-1:0][GfW-1:0]   syn1;
    logic [LamLen-1:0][GfW-1:0]   lam0;
    logic [LamLen-1:0][GfW-1:0]   lam1;
    logic [LamLen-1:0][GfW-1:0]   bb0;
    logic [LamLen-1:0][GfW-1:0]   bb1;
    logic [DeltaMax-1:0][GfW-1:0] omg0;
    logic [DeltaMax-1:0][GfW-1:0] omg1;
    logic [PubLanes-1:0][GfW-1:0] acc0;
    logic [PubLanes-1:0][GfW-1:0] acc1;
    logic [MulLanes-1:0][GfW-1:0] lane0;
    logic [MulLanes-1:0][GfW-1:0] lane1;
    logic [MulLanes-1:0][GfW-1:0] keep0;
    logic [MulLanes-1:0][GfW-1:0] keep1;
    gf_t                          gam0;
    gf_t                          gam1;
    gf_t                          dsc0;
    gf_t                          dsc1;
    gf_t                          kc0;
    gf_t                          kc1;
    gf_t                          fb0;
    gf_t                          fb1;
    dpk_rs_tag_t                  tag_s1;
    dpk_rs_tag_t                  tag_s2;
    logic                         last_s1;
    logic [ChienLanes-1:0]        zero0;
    logic [ChienLanes-1:0]        zero1;
  } frozen_t;

  logic need, stall;
  frozen_t frozen;

  assign need  = en_in && !clear_in && !start_in && u_dut.u_ctrl.masked;
  assign stall = need && !valid_in;

  always_comb begin
    frozen = '0;
    frozen.state = u_dut.state_q;
    frozen.idx = u_dut.idx_q;
    frozen.grp = u_dut.grp_q;
    frozen.step = u_dut.step_q;
    for (int j = 0; j < int'(N1Max); j++) begin
      frozen.sym0[j] = u_dut.sym0_q[j];
      frozen.sym1[j] = u_dut.sym1_q[j];
    end
    for (int j = 0; j < int'(SynMax); j++) begin
      frozen.syn0[j] = u_dut.syn0_q[j];
      frozen.syn1[j] = u_dut.syn1_q[j];
    end
    for (int j = 0; j < int'(LamLen); j++) begin
      frozen.lam0[j] = u_dut.lam0_q[j];
      frozen.lam1[j] = u_dut.lam1_q[j];
      frozen.bb0[j]  = u_dut.bb0_q[j];
      frozen.bb1[j]  = u_dut.bb1_q[j];
    end
    for (int j = 0; j < int'(DeltaMax); j++) begin
      frozen.omg0[j] = u_dut.omg0_q[j];
      frozen.omg1[j] = u_dut.omg1_q[j];
    end
    for (int j = 0; j < int'(PubLanes); j++) begin
      frozen.acc0[j] = u_dut.acc0_q[j];
      frozen.acc1[j] = u_dut.acc1_q[j];
    end
    for (int j = 0; j < int'(MulLanes); j++) begin
      frozen.lane0[j] = u_dut.lane_q0[j];
      frozen.lane1[j] = u_dut.lane_q1[j];
      frozen.keep0[j] = u_dut.keep0_q[j];
      frozen.keep1[j] = u_dut.keep1_q[j];
    end
    frozen.gam0 = u_dut.gam0_q;
    frozen.gam1 = u_dut.gam1_q;
    frozen.dsc0 = u_dut.dsc0_q;
    frozen.dsc1 = u_dut.dsc1_q;
    frozen.kc0 = u_dut.kc0_q;
    frozen.kc1 = u_dut.kc1_q;
    frozen.fb0 = u_dut.fb0_q;
    frozen.fb1 = u_dut.fb1_q;
    frozen.tag_s1 = u_dut.tag_s1_q;
    frozen.tag_s2 = u_dut.tag_s2_q;
    frozen.last_s1 = u_dut.last_s1;
    frozen.zero0 = u_dut.zero0;
    frozen.zero1 = u_dut.zero1;
  end

  logic stall_q;

  dpk_fv_draw_rules #(
      .HeldW($bits(frozen_t))
  ) u_rules (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .draw_i   (draw),
      .valid_i  (valid_in),
      .allowed_i(en_in && !clear_in),
      .need_i   (need),
      .stall_i  (stall),
      .held_i   (frozen),
      .stall_q_o(stall_q)
  );

  always @(*) begin
    if (rst_ni) begin
      // no symbol or word moves on either side while a masked step waits
      if (stall) begin
        assert (!rm_ready && !scratch_ready);
        assert (!sym0_out.valid && !scratch_strm0_out.valid);
      end

      // the wait holds every register the draw would feed or advance, and no done follows
      if (stall_q) begin
        assert (!done);
      end
    end
  end

  // a masked step waits for an offer, and draws it when it comes
  always @(*) begin
    if (rst_ni) begin
      cover (stall);
      cover (stall_q && need && valid_in);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{sym1_out, scratch_strm1_out};

endmodule
