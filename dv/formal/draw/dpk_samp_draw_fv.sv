module dpk_samp_draw_fv
  import dpk_pkg::*;
  import dpk_conv_pkg::*;
  import dpk_samp_pkg::*;
(
    input logic                              clk_i,
    input logic                              en_in,
    input logic                              clear_in,
    input logic                              start_in,
    input dpk_samp_cmd_t                     cmd_in,
    input dpk_param_t                        param_in,
    input dpk_strm_t                         strm0_in,
    input dpk_strm_t                         strm1_in,
    input logic              [    CoefW-1:0] coef0_rdata_in,
    input logic              [    CoefW-1:0] coef1_rdata_in,
    input logic              [RandSampW-1:0] rand_in,
    input logic                              valid_in,
    input dpk_conv_b2a_out_t                 b2a0_in,
    input dpk_conv_b2a_out_t                 b2a1_in,
    input dpk_conv_red_out_t                 red0_in,
    input dpk_conv_red_out_t                 red1_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic done, keccak_ready, draw, conv_adv;
  dpk_coef_req_t coef0_req, coef1_req;
  dpk_dense_req_t dense_req;
  logic [ConvRandW-1:0] conv_rand;
  dpk_conv_b2a_in_t b2a0_out, b2a1_out;
  dpk_conv_red_in_t red0_out, red1_out;

  dpk_samp u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seq_samp_en_i      (en_in),
      .seq_samp_clear_i   (clear_in),
      .seq_samp_start_i   (start_in),
      .seq_samp_cmd_i     (cmd_in),
      .samp_seq_done_o    (done),
      .seq_all_param_i    (param_in),
      .keccak_samp_strm0_i(strm0_in),
      .keccak_samp_strm1_i(strm1_in),
      .samp_keccak_ready_o(keccak_ready),
      .samp_coef0_req_o   (coef0_req),
      .samp_coef1_req_o   (coef1_req),
      .coef0_samp_rdata_i (coef0_rdata_in),
      .coef1_samp_rdata_i (coef1_rdata_in),
      .samp_dense_req_o   (dense_req),
      .prng_samp_rand_i   (rand_in),
      .prng_samp_valid_i  (valid_in),
      .samp_prng_draw_o   (draw),
      .samp_conv_adv_o    (conv_adv),
      .samp_conv_rand_o   (conv_rand),
      .samp_conv_b2a0_o   (b2a0_out),
      .samp_conv_b2a1_o   (b2a1_out),
      .conv_samp_b2a0_i   (b2a0_in),
      .conv_samp_b2a1_i   (b2a1_in),
      .samp_conv_red0_o   (red0_out),
      .samp_conv_red1_o   (red1_out),
      .conv_samp_red0_i   (red0_in),
      .conv_samp_red1_i   (red1_in)
  );

  // The sample pipeline and the compares need randomness in their own states (the unit's in_pipe
  // and in_match). A wait holds the control, every pointer and count, the byte buffer, the bank and
  // the registers of each pipeline stage.
  localparam int unsigned PtrW = CoefAddrW + 1;

  typedef struct packed {
    dpk_samp_state_e                state;
    logic [PtrW-1:0]                wp;
    logic [PtrW-1:0]                rp;
    logic [PtrW-1:0]                sp;
    logic [PtrW-1:0]                vec_start;
    logic [PtrW-1:0]                vec_end;
    logic [PtrW-1:0]                left;
    logic [1:0]                     vec_idx;
    logic [BlockCountW-1:0]         block_words;
    logic [BankCountW-1:0]          bank_count;
    logic [PtrW-1:0]                step;
    logic [4:0]                     settle;
    logic [WordCountW-1:0]          vect_count;
    logic [PtrW-1:0]                extract_count;
    logic [PtrW-1:0]                word_count;
    logic [7:0]                     run_left;
    logic [BankIdxW-1:0]            chain_source;
    logic [1:0]                     chain_phase;
    logic [InflightW-1:0]           inflight;
    logic                           capture;
    logic [BankIdxW-1:0]            capture_idx;
    logic [BankSize-1:0][CoefW-1:0] bank0;
    logic [BankSize-1:0][CoefW-1:0] bank1;
    logic                           cmp_valid;
    logic                           cmp_from_ram;
    logic                           cmp_index;
    logic [BankIdxW-1:0]            cmp_bank;
    logic [BankSize-1:0]            accept;
    logic                           below_threshold;
    logic [NW-1:0]                  scale_index;
    logic [NW-1:0]                  scale_span;
    logic [BufferCountW-1:0]        byte_count;
    logic [8*BufferBytes-1:0]       bytes0;
    logic [8*BufferBytes-1:0]       bytes1;
    logic                           thr_cout0;
    logic                           thr_cout1;
    logic                           slot_at_threshold;
    logic                           accept_at_output;
    logic [ReduceW-1:0]             rem0;
    logic [ReduceW-1:0]             rem1;
    logic                           rem_valid;
    logic                           scale_valid;
    logic [SupportW-1:0]            support0;
    logic [SupportW-1:0]            support1;
    logic [BankSize-1:0]            seen0;
    logic [BankSize-1:0]            seen1;
    logic [BankSize-1:0]            equal0;
    logic [BankSize-1:0]            equal1;
    logic [BankSize-1:0][CoefW-1:0] final0;
    logic [BankSize-1:0][CoefW-1:0] final1;
  } frozen_t;

  logic in_pipe, in_match, need, stall;
  frozen_t frozen;

  assign in_pipe = u_dut.in_pipe;
  assign in_match = u_dut.in_match;
  assign need = en_in && !clear_in && (in_pipe || in_match);
  assign stall = need && !valid_in;

  always_comb begin
    frozen = '{
        state: u_dut.state_q,
        wp: u_dut.wp_q,
        rp: u_dut.rp_q,
        sp: u_dut.sp_q,
        vec_start: u_dut.vec_start_q,
        vec_end: u_dut.vec_end_q,
        left: u_dut.left_q,
        vec_idx: u_dut.vec_idx_q,
        block_words: u_dut.block_words_q,
        bank_count: u_dut.bank_count_q,
        step: u_dut.step_q,
        settle: u_dut.settle_q,
        vect_count: u_dut.vect_count_q,
        extract_count: u_dut.extract_count_q,
        word_count: u_dut.word_count_q,
        run_left: u_dut.run_left_q,
        chain_source: u_dut.chain_source_q,
        chain_phase: u_dut.chain_phase_q,
        inflight: u_dut.inflight_q,
        capture: u_dut.capture_q,
        capture_idx: u_dut.capture_idx_q,
        bank0: '0,
        bank1: '0,
        cmp_valid: u_dut.cmp_valid_q,
        cmp_from_ram: u_dut.cmp_from_ram_q,
        cmp_index: u_dut.cmp_index_q,
        cmp_bank: u_dut.cmp_bank_q,
        accept: u_dut.accept_q,
        below_threshold: u_dut.below_threshold_q,
        scale_index: u_dut.scale_index_q,
        scale_span: u_dut.scale_span_q,
        byte_count: u_dut.u_bytes.count_q,
        bytes0: u_dut.u_bytes.bytes0_q,
        bytes1: u_dut.u_bytes.bytes1_q,
        thr_cout0: u_dut.thr_cout0,
        thr_cout1: u_dut.thr_cout1,
        slot_at_threshold: u_dut.slot_at_threshold,
        accept_at_output: u_dut.accept_at_output,
        rem0: u_dut.rem0,
        rem1: u_dut.rem1,
        rem_valid: u_dut.rem_valid,
        scale_valid: u_dut.scale_valid,
        support0: u_dut.support0,
        support1: u_dut.support1,
        seen0: u_dut.seen0,
        seen1: u_dut.seen1,
        equal0: u_dut.equal0,
        equal1: u_dut.equal1,
        final0: '0,
        final1: '0
    };
    for (int k = 0; k < int'(BankSize); k++) begin
      frozen.bank0[k]  = u_dut.bank0_q[k];
      frozen.bank1[k]  = u_dut.bank1_q[k];
      frozen.final0[k] = u_dut.final0[k];
      frozen.final1[k] = u_dut.final1[k];
    end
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
      // a wait takes no squeeze word, moves no conversion and touches no ram
      if (stall) begin
        assert (!u_dut.take_word && !conv_adv && !b2a0_out.valid);
        assert (!coef0_req.cs && !coef1_req.cs && !dense_req.cs);
      end

      // the wait holds every register the draw would feed or advance, and no done follows
      if (stall_q) begin
        assert (!done);
      end

      // a vector command never runs in word mode
      if (u_dut.state_q == StVect) assert (!u_dut.word_mode_q);
    end
  end

  // The pipeline waits for an offer and draws it when it comes. The compares start only once the
  // first sample has passed the word scaling, over 70 cycles after a start, which is beyond the
  // cover budget, so their wait is reached in the unit test only.
  always @(*) begin
    if (rst_ni) begin
      cover (stall && in_pipe && !in_match);
      cover (stall_q && need && valid_in);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{keccak_ready, conv_rand, b2a1_out, red0_out, red1_out};

endmodule
