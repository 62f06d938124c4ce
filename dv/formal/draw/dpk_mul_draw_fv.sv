module dpk_mul_draw_fv
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input logic                            clk_i,
    input logic                            en_in,
    input logic                            clear_in,
    input logic                            start_in,
    input dpk_mul_cmd_t                    cmd_in,
    input dpk_param_t                      param_in,
    input logic             [RandMulW-1:0] rand_in,
    input logic                            valid_in,
    input dpk_submodn_rsp_t                conv_rsp_in,
    input logic             [   CoefW-1:0] coef0_rdata_in,
    input logic             [   CoefW-1:0] coef1_rdata_in,
    input logic             [   WordW-1:0] dense_rdata_in,
    input logic             [   WordW-1:0] acc0_rdata_in,
    input logic             [   WordW-1:0] acc1_rdata_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  dpk_dense_req_t dense_req[MaxLanes];
  logic [WordW-1:0] dense_rdata[MaxLanes];
  dpk_coef_req_t coef0_req, coef1_req;
  dpk_acc_rd_req_t acc0_rd, acc1_rd;
  dpk_acc_wr_req_t acc0_wr, acc1_wr;
  dpk_submodn_req_t conv_req;
  logic [RandMulAuxW-1:0] conv_rand;
  logic done, draw, want, boundary, conv_stall;

  for (genvar r = 0; r < MaxLanes; r++) begin : g_rdata
    assign dense_rdata[r] = dense_rdata_in;
  end

  // every lane gate stays open, since the proof clock cannot pass a gate
  dpk_mul u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .seq_mul_en_i           (en_in),
      .seq_mul_clear_i        (clear_in),
      .seq_mul_start_i        (start_in),
      .seq_mul_cmd_i          (cmd_in),
      .seq_all_param_i        (param_in),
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
      .mul_conv_submodn_o     (conv_req),
      .mul_conv_submodn_rand_o(conv_rand),
      .mul_conv_stall_o       (conv_stall),
      .conv_mul_submodn_i     (conv_rsp_in),
      .prng_mul_rand_i        (rand_in),
      .prng_mul_valid_i       (valid_in),
      .mul_prng_draw_o        (draw),
      .mul_prng_want_o        (want),
      .mul_prng_boundary_o    (boundary),
      .seq_mul_lane_gate_i    ('1)
  );

  // chunk states of the control, in the order of its enum
  localparam logic [2:0] CtrlIdle = 3'd0;
  localparam logic [2:0] CtrlWait = 3'd1;
  localparam logic [2:0] CtrlLoad = 3'd2;
  localparam logic [2:0] CtrlSetup = 3'd3;
  localparam logic [2:0] CtrlSweep = 3'd4;
  localparam logic [2:0] CtrlBound = 3'd5;
  localparam logic [2:0] CtrlDone = 3'd6;

  // Randomness is needed by a sweep step (ctrl_advance), by the sampler and the conversions of the
  // next chunk (prep_ctrl_aux_busy), by the mask words of a new job and by the hiding start,
  // jitter and select bits while the auxiliary word is free. Every one of them waits on go. The
  // clear does not gate go, so a running unit also needs and draws in the cycle it is cleared, and
  // the hold applies only to a running cycle without a clear.
  logic [2:0] state;
  logic live, run, need_sweep, need_prime, need_hiding, need_select, need, stall;

  assign state = u_dut.u_ctrl.state_q;
  assign live = en_in && state != CtrlIdle;
  assign run = live && !clear_in;
  assign need_sweep = state == CtrlSweep && !(u_dut.u_ctrl.both && u_dut.u_ctrl.sel_count_q == '0);
  assign need_prime = state == CtrlWait && !u_dut.u_ctrl.primed;
  assign need_hiding = u_dut.u_ctrl.hide_q && u_dut.u_ctrl.aux_free && u_dut.u_ctrl.tj_wanted
      && !u_dut.u_ctrl.tj_valid_q;
  assign need_select = u_dut.u_ctrl.hide_q && u_dut.u_ctrl.aux_free && !need_hiding
      && !u_dut.u_ctrl.sel_full && state != CtrlDone;
  assign need = live && (need_sweep || u_dut.prep_ctrl_aux_busy || need_prime || need_hiding
      || need_select);
  assign stall = run && !valid_in;

  // The mask register, the select buffer and the sampled rotation hold through any cycle without an
  // offer. The sweep position and the token pipeline are loaded in the setup cycle of a chunk, the
  // sampler's slot walk restarts when the next chunk is kicked off and the hiding start is cleared
  // at a chunk load, so each of them holds outside that cycle.
  typedef struct packed {
    logic [1:0][StepW-1:0]       issued;
    logic [1:0][PosW-1:0]        pos;
    logic [2:0]                  drain;
    dpk_mul_tok_t [SweepDrain:1] tok;
    logic [StepW-1:0]            step;
  } sweep_t;

  typedef struct packed {
    logic [2:0]                      prime;
    logic [SelBufW-1:0]              sel;
    logic [SelCountW-1:0]            sel_count;
    logic [MaskWords-1:0][WordW-1:0] mask;
    logic [WordW-1:0]                sigma;
    logic [WordW-1:0]                sigma_out;
    logic [NW-1:0]                   rot;
  } frozen_t;

  typedef struct packed {
    logic [LaneW-1:0]              lane;
    logic                          second;
    logic                          phase;
    dpk_mul_slot_t [SlotCount-1:0] tag;
    logic [SlotCountW-1:0]         req_count;
    logic [SlotCountW-1:0]         rsp_count;
  } walk_t;

  typedef struct packed {
    logic             valid;
    logic [PosW-1:0]  t1;
    logic [StepW-1:0] len_a;
  } hiding_t;

  sweep_t  sweep;
  frozen_t frozen;
  walk_t   walk;
  hiding_t hiding;

  assign sweep = '{
          issued: u_dut.u_ctrl.issued_q,
          pos: u_dut.u_ctrl.pos_q,
          drain: u_dut.u_ctrl.drain_q,
          tok: u_dut.u_ctrl.tok_q,
          step: u_dut.u_ctrl.step_q
      };
  assign frozen = '{
          prime: u_dut.u_ctrl.prime_q,
          sel: u_dut.u_ctrl.sel_q,
          sel_count: u_dut.u_ctrl.sel_count_q,
          mask: u_dut.u_mask.shift_q,
          sigma: u_dut.u_mask.sigma_q,
          sigma_out: u_dut.u_mask.sigma_out_q,
          rot: u_dut.u_prep.rot_q
      };
  assign walk = '{
          lane: u_dut.u_prep.lane_q,
          second: u_dut.u_prep.second_q,
          phase: u_dut.u_prep.phase_q,
          tag: u_dut.u_prep.tag_q,
          req_count: u_dut.u_prep.req_count_q,
          rsp_count: u_dut.u_prep.rsp_count_q
      };
  assign hiding = '{
          valid: u_dut.u_ctrl.tj_valid_q,
          t1: u_dut.u_ctrl.t1_q,
          len_a: u_dut.u_ctrl.len_a_q
      };

  logic stall_q;

  dpk_fv_draw_rules #(
      .HeldW  ($bits(frozen_t)),
      .HasWant(1'b1)
  ) u_rules (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .draw_i   (draw),
      .valid_i  (valid_in),
      .allowed_i(en_in),
      .need_i   (need),
      .stall_i  (stall),
      .held_i   (frozen),
      .want_i   (want),
      .stall_q_o(stall_q)
  );

  // previous cycle
  logic aux_busy_q, kick_q;
  logic [2:0] state_q, prep_state_q;
  sweep_t  sweep_q;
  walk_t   walk_q;
  hiding_t hiding_q;

  always @(posedge clk_i) begin
    aux_busy_q <= u_dut.prep_ctrl_aux_busy;
    kick_q <= u_dut.ctrl_prep_start;
    state_q <= state;
    prep_state_q <= u_dut.u_prep.state_q;
    sweep_q <= sweep;
    walk_q <= walk;
    hiding_q <= hiding;
  end

  logic dense_cs;

  always_comb begin
    dense_cs = 1'b0;
    for (int r = 0; r < int'(MaxLanes); r++) dense_cs |= dense_req[r].cs;
  end

  always @(*) begin
    if (rst_ni) begin
      // no conversion request, coefficient read or accumulator access while nothing is offered
      if (stall) begin
        assert (!conv_req.valid && !coef0_req.cs && !coef1_req.cs);
        assert (!acc0_rd.cs && !acc0_wr.cs && !acc1_rd.cs && !acc1_wr.cs && !dense_cs);
      end

      // the wait holds every register the draw would feed or advance, and no done follows
      if (stall_q) begin
        if (state_q != CtrlSetup) assert (sweep == sweep_q);
        if (!kick_q) assert (walk == walk_q);
        if (state_q != CtrlLoad) assert (hiding == hiding_q);
        if (state_q == CtrlSweep) assert (state == CtrlSweep);
        if (aux_busy_q && !kick_q) assert (u_dut.u_prep.state_q == prep_state_q);
        assert (state != CtrlDone);
      end

      // Control states, for the induction. A waiting sweep step reads the lookahead again in the
      // next cycle, so the lookahead must match the held counters in every sweep cycle.
      assert (state != 3'd7);
      if (u_dut.prep_ctrl_aux_busy) begin
        assert (state == CtrlIdle || state == CtrlWait || state == CtrlBound
            || ((state == CtrlSetup || state == CtrlSweep) && !u_dut.u_ctrl.last_chunk));
      end
      if (u_dut.u_ctrl.kick_q) begin
        assert (state == CtrlWait || (state == CtrlSetup && !u_dut.u_ctrl.last_chunk));
      end
      if (state == CtrlSweep && !(en_in && clear_in) && !u_dut.u_ctrl.issue) begin
        assert (u_dut.u_ctrl.elig_q == u_dut.u_ctrl.elig_d);
      end
    end
  end

  // a sweep step, the sampler and the mask words of a job each wait for an offer, and a step
  // draws it when it comes
  always @(*) begin
    if (rst_ni) begin
      cover (stall && need_sweep);
      cover (stall && u_dut.prep_ctrl_aux_busy);
      cover (stall && need_prime);
      cover (stall_q && state_q == CtrlSweep && need_sweep && valid_in);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{done, boundary, conv_rand, conv_stall};

endmodule
