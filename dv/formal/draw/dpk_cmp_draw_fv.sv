module dpk_cmp_draw_fv
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input logic                         clk_i,
    input logic                         en_in,
    input logic                         clear_in,
    input logic                         start_in,
    input dpk_cmp_cmd_t                 cmd_in,
    input dpk_strm_t                    acc_strm0_in,
    input dpk_strm_t                    acc_strm1_in,
    input dpk_strm_t                    ct_strm_in,
    input dpk_strm_t                    scratch_strm0_in,
    input dpk_strm_t                    scratch_strm1_in,
    input logic                         scratch_ready_in,
    input logic         [     CtxW-1:0] ctx_in,
    input logic                         key_ready_in,
    input logic         [RandSampW-1:0] rand_in,
    input logic                         valid_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  dpk_strm_t out_strm0, out_strm1;
  logic done, acc_ready, ct_ready, scratch_ready, draw;
  logic key_valid, key_share;
  logic [KeyW-1:0] key_data;
  logic [CtxW-1:0] key_ctx;

  dpk_cmp u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seq_cmp_en_i       (en_in),
      .seq_cmp_clear_i    (clear_in),
      .seq_cmp_start_i    (start_in),
      .seq_cmp_cmd_i      (cmd_in),
      .seq_all_param_i    ('0),
      .cmp_seq_done_o     (done),
      .acc_cmp_strm0_i    (acc_strm0_in),
      .acc_cmp_strm1_i    (acc_strm1_in),
      .cmp_acc_ready_o    (acc_ready),
      .ct_cmp_strm_i      (ct_strm_in),
      .cmp_ct_ready_o     (ct_ready),
      .scratch_cmp_strm0_i(scratch_strm0_in),
      .scratch_cmp_strm1_i(scratch_strm1_in),
      .cmp_scratch_ready_o(scratch_ready),
      .cmp_scratch_strm0_o(out_strm0),
      .cmp_scratch_strm1_o(out_strm1),
      .scratch_cmp_ready_i(scratch_ready_in),
      .host_cmp_ctx_i     (ctx_in),
      .key_valid_o        (key_valid),
      .key_ready_i        (key_ready_in),
      .key_data_o         (key_data),
      .key_ctx_o          (key_ctx),
      .key_share_o        (key_share),
      .prng_cmp_rand_i    (rand_in),
      .prng_cmp_valid_i   (valid_in),
      .cmp_prng_draw_o    (draw)
  );

  // The checker's masked steps, a word step only once both streams offer a word. A start resets
  // the word and drain counts in any state, so it counts as a restart here. The frozen set is the
  // checker's gadget registers with the control and the held key words.
  typedef struct packed {
    dpk_cmp_state_e                 state;
    logic [KeyIdxW-1:0]             word;
    logic [DrainW-1:0]              drain;
    logic [WordW-1:0]               x0;
    logic [WordW-1:0]               x1;
    logic [DrainCycles-1:0]         vld;
    logic                           eq0;
    logic                           eq1;
    logic                           acc0;
    logic                           acc1;
    logic [WordW-1:0]               sel0;
    logic [WordW-1:0]               sel1;
    logic [WordW-1:0]               diff0;
    logic [WordW-1:0]               diff1;
    logic [KeyWords-1:0][WordW-1:0] hold0;
    logic [KeyWords-1:0][WordW-1:0] hold1;
  } frozen_t;

  logic run, masked, need, stall;
  frozen_t frozen;

  assign run = en_in && !clear_in;
  assign masked = u_dut.state_q == StInit || u_dut.state_q == StDrain
      || u_dut.state_q == StSelMul
      || (u_dut.state_q == StWords && acc_strm0_in.valid && ct_strm_in.valid);
  assign need = run && !start_in && masked;
  assign stall = need && !valid_in;

  assign frozen = '{
          state: u_dut.state_q,
          word: u_dut.word_q,
          drain: u_dut.drain_q,
          x0: u_dut.x0_q,
          x1: u_dut.x1_q,
          vld: u_dut.vld_q,
          eq0: u_dut.eq0,
          eq1: u_dut.eq1,
          acc0: u_dut.acc0,
          acc1: u_dut.acc1,
          sel0: u_dut.sel0,
          sel1: u_dut.sel1,
          diff0: u_dut.diff0_q,
          diff1: u_dut.diff1_q,
          hold0: u_dut.hold0_q,
          hold1: u_dut.hold1_q
      };

  logic stall_q;

  dpk_fv_draw_rules #(
      .HeldW($bits(frozen_t))
  ) u_rules (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .draw_i   (draw),
      .valid_i  (valid_in),
      .allowed_i(run),
      .need_i   (need),
      .stall_i  (stall),
      .held_i   (frozen),
      .stall_q_o(stall_q)
  );

  always @(*) begin
    if (rst_ni) begin
      // no word is taken while the step waits
      if (stall) assert (!acc_ready && !ct_ready && !scratch_ready);

      // the wait holds every register the draw would feed, and the command is not done
      if (stall_q) begin
        assert (u_dut.state_q != StDone);
      end

      // share 1 of the key is loaded only in the gap cycle
      if (u_dut.state_q != StKeyGap) assert (!u_dut.load1_q);
    end
  end

  // every masked step waits for an offer, and draws it when it comes
  always @(*) begin
    if (rst_ni) begin
      cover (stall && u_dut.state_q == StInit);
      cover (stall && u_dut.state_q == StWords);
      cover (stall && u_dut.state_q == StDrain);
      cover (stall && u_dut.state_q == StSelMul);
      cover (stall_q && need && valid_in);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{done, out_strm0, out_strm1, key_valid, key_share, key_data, key_ctx};

endmodule
