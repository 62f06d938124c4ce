module dpk_cmp_draw_fv
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input logic                         clk_i,
    input logic                         en_in,
    input logic                         clear_in,
    input logic                         start_in,
    input dpk_cmp_cmd_t                 cmd_in,
    input dpk_param_t                   param_in,
    input dpk_strm_t                    acc_strm0_in,
    input dpk_strm_t                    acc_strm1_in,
    input dpk_strm_t                    ct_strm_in,
    input dpk_strm_t                    keccak_strm0_in,
    input dpk_strm_t                    keccak_strm1_in,
    input logic                         wr_ready_in,
    input dpk_strm_t                    scratch_strm0_in,
    input dpk_strm_t                    scratch_strm1_in,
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

  dpk_strm_t wr_strm0, wr_strm1;
  logic done, acc_ready, ct_ready, keccak_ready, scratch_ready, draw;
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
      .seq_all_param_i    (param_in),
      .cmp_seq_done_o     (done),
      .acc_cmp_strm0_i    (acc_strm0_in),
      .acc_cmp_strm1_i    (acc_strm1_in),
      .cmp_acc_ready_o    (acc_ready),
      .ct_cmp_strm_i      (ct_strm_in),
      .cmp_ct_ready_o     (ct_ready),
      .keccak_cmp_strm0_i (keccak_strm0_in),
      .keccak_cmp_strm1_i (keccak_strm1_in),
      .cmp_keccak_ready_o (keccak_ready),
      .cmp_wr_strm0_o     (wr_strm0),
      .cmp_wr_strm1_o     (wr_strm1),
      .wr_cmp_ready_i     (wr_ready_in),
      .scratch_cmp_strm0_i(scratch_strm0_in),
      .scratch_cmp_strm1_i(scratch_strm1_in),
      .cmp_scratch_ready_o(scratch_ready),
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

  // gadget and count registers of one pass, and of the select
  typedef struct packed {
    logic [WordW-1:0]       diff0;
    logic [WordW-1:0]       diff1;
    logic [StrbW-1:0]       strb;
    logic [DrainCycles-1:0] valid;
    logic                   eq0;
    logic                   eq1;
    logic                   acc0;
    logic                   acc1;
    logic [PassWordsW-1:0]  words;
    logic [PassBytesW-1:0]  bytes;
    logic [PassWordsW-1:0]  words_exp;
    logic [PassBytesW-1:0]  bytes_exp;
  } pass_regs_t;

  typedef struct packed {
    logic [WordW-1:0] diff_and0;
    logic [WordW-1:0] diff_and1;
    logic [WordW-1:0] both_and0;
    logic [WordW-1:0] both_and1;
    logic [WordW-1:0] mask_and0;
    logic [WordW-1:0] mask_and1;
    logic [WordW-1:0] base0;
    logic [WordW-1:0] base1;
  } sel_regs_t;

  // The masked steps, a word step only once both streams offer a word. A start reloads the step
  // count in any state, so it counts as a restart here. The frozen set is the control, both
  // passes, the select gadgets and both key registers with their load counts. The output register
  // still takes the result of the draw before a wait, so it is left out.
  typedef struct packed {
    dpk_cmp_state_e                 state;
    logic [PhaseW-1:0]              phase;
    dpk_cmp_pass_e                  pass;
    logic                           share;
    pass_regs_t                     pass_a;
    pass_regs_t                     pass_b;
    sel_regs_t                      sel;
    logic [KeyWords-1:0][WordW-1:0] bar0;
    logic [KeyWords-1:0][WordW-1:0] bar1;
    logic [KeyWords-1:0][WordW-1:0] prime0;
    logic [KeyWords-1:0][WordW-1:0] prime1;
    logic [LoadsW-1:0]              bar_loads;
    logic [LoadsW-1:0]              prime_loads;
  } frozen_t;

  logic run, clear, masked, need, stall;
  pass_regs_t pass_a, pass_b;
  sel_regs_t sel;
  frozen_t   frozen;

  assign run = en_in && !clear_in;
  assign clear = en_in && clear_in;
  assign masked = u_dut.state_q == StInit || u_dut.state_q == StDrain
      || u_dut.state_q == StSelect
      || (u_dut.state_q == StWords && acc_strm0_in.valid && ct_strm_in.valid);
  assign need = run && !start_in && masked;
  assign stall = need && !valid_in;

  assign pass_a = '{
          diff0: u_dut.u_pass_a.diff0_q,
          diff1: u_dut.u_pass_a.diff1_q,
          strb: u_dut.u_pass_a.strb_q,
          valid: u_dut.u_pass_a.valid_q,
          eq0: u_dut.u_pass_a.eq0,
          eq1: u_dut.u_pass_a.eq1,
          acc0: u_dut.u_pass_a.acc0,
          acc1: u_dut.u_pass_a.acc1,
          words: u_dut.u_pass_a.words_q,
          bytes: u_dut.u_pass_a.bytes_q,
          words_exp: u_dut.u_pass_a.words_exp_q,
          bytes_exp: u_dut.u_pass_a.bytes_exp_q
      };
  assign pass_b = '{
          diff0: u_dut.u_pass_b.diff0_q,
          diff1: u_dut.u_pass_b.diff1_q,
          strb: u_dut.u_pass_b.strb_q,
          valid: u_dut.u_pass_b.valid_q,
          eq0: u_dut.u_pass_b.eq0,
          eq1: u_dut.u_pass_b.eq1,
          acc0: u_dut.u_pass_b.acc0,
          acc1: u_dut.u_pass_b.acc1,
          words: u_dut.u_pass_b.words_q,
          bytes: u_dut.u_pass_b.bytes_q,
          words_exp: u_dut.u_pass_b.words_exp_q,
          bytes_exp: u_dut.u_pass_b.bytes_exp_q
      };
  assign sel = '{
          diff_and0: u_dut.diff_and0,
          diff_and1: u_dut.diff_and1,
          both_and0: u_dut.both_and0,
          both_and1: u_dut.both_and1,
          mask_and0: u_dut.mask_and0,
          mask_and1: u_dut.mask_and1,
          base0: u_dut.base0_q,
          base1: u_dut.base1_q
      };
  assign frozen = '{
          state: u_dut.state_q,
          phase: u_dut.phase_q,
          pass: u_dut.pass_q,
          share: u_dut.share_q,
          pass_a: pass_a,
          pass_b: pass_b,
          sel: sel,
          bar0: u_dut.bar0_q,
          bar1: u_dut.bar1_q,
          prime0: u_dut.prime0_q,
          prime1: u_dut.prime1_q,
          bar_loads: u_dut.bar_loads_q,
          prime_loads: u_dut.prime_loads_q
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

  // The consumers of a draw: pass A, pass B or the select, whose gadgets are the only ones that
  // take randomness in that cycle. The select's late gadgets take the R word of the same draw.
  logic use_a, use_b, use_sel;

  assign use_a   = u_dut.init_a || u_dut.adv_a;
  assign use_b   = u_dut.init_b || u_dut.adv_b;
  assign use_sel = u_dut.diff_en || u_dut.late_en;

  // previous cycle
  logic use_a_q, use_b_q, use_sel_q, clear_q;
  pass_regs_t pass_a_q, pass_b_q;
  sel_regs_t sel_q;

  always @(posedge clk_i) begin
    use_a_q   <= use_a;
    use_b_q   <= use_b;
    use_sel_q <= use_sel;
    clear_q   <= clear;
    pass_a_q  <= pass_a;
    pass_b_q  <= pass_b;
    sel_q     <= sel;
  end

  // draws of the running select, and of its late gadgets, since its start
  logic [PhaseW-1:0] sel_draws_q, late_draws_q;
  logic launch;

  assign launch = u_dut.launch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_draws_q  <= '0;
      late_draws_q <= '0;
    end else if (clear || launch) begin
      sel_draws_q  <= '0;
      late_draws_q <= '0;
    end else begin
      if (u_dut.state_q == StSelect && draw) sel_draws_q <= sel_draws_q + 1'b1;
      if (u_dut.late_en) late_draws_q <= late_draws_q + 1'b1;
    end
  end

  always @(*) begin
    if (rst_ni) begin
      // no word is taken while the step waits
      if (stall) assert (!acc_ready && !ct_ready && !keccak_ready && !scratch_ready);

      // the wait holds every register the draw would feed, and the command is not done
      if (stall_q) begin
        assert (u_dut.state_q != StDone);
      end

      // each draw goes to exactly one consumer, and no gadget takes randomness without a draw
      assert (!(use_a && use_b) && !(use_a && use_sel) && !(use_b && use_sel));
      assert (draw == (use_a || use_b || use_sel));
      if (use_a || use_b) begin
        assert (u_dut.state_q == StInit || u_dut.state_q == StWords || u_dut.state_q == StDrain);
        assert ((u_dut.pass_q == CmpPassA) == use_a);
      end
      if (use_sel) assert (u_dut.state_q == StSelect);
      if (u_dut.late_en) assert (u_dut.phase_q != '0);

      // a consumer that takes no draw holds its gadgets and counts
      if (!use_a_q && !clear_q) assert (pass_a == pass_a_q);
      if (!use_b_q && !clear_q) assert (pass_b == pass_b_q);
      if (!use_sel_q && !clear_q) assert (sel == sel_q);

      // a select draws once per step of its phase, and the late gadgets once per key word, so
      // every R word comes from a draw of its own
      if (u_dut.state_q == StSelect) begin
        assert (sel_draws_q == u_dut.phase_q && u_dut.phase_q < PhaseW'(SelDraws));
        assert (late_draws_q == ((u_dut.phase_q == '0) ? '0 : u_dut.phase_q - 1'b1));
      end
      if (u_dut.state_q == StSelEnd) begin
        assert (sel_draws_q == PhaseW'(SelDraws) && late_draws_q == PhaseW'(KeyWords));
      end
    end
  end

  // every masked step waits for an offer, and draws it when it comes
  always @(*) begin
    if (rst_ni) begin
      cover (stall && u_dut.state_q == StInit && u_dut.pass_q == CmpPassB);
      cover (stall && u_dut.state_q == StWords);
      cover (stall && u_dut.state_q == StDrain);
      cover (stall && u_dut.state_q == StSelect && u_dut.phase_q != '0);
      cover (stall_q && need && valid_in);
      cover (u_dut.state_q == StSelEnd);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{done, wr_strm0, wr_strm1, key_valid, key_share, key_data, key_ctx};

endmodule
