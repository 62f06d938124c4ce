module dpk_prng_draw
  import dpk_pkg::*;
  import dpk_prng_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      ctrl_draw_en_i,
    input  logic                      ctrl_draw_clear_i,
    input  logic                      seq_prng_draw_start_i,
    input  dpk_draw_cmd_t             seq_prng_draw_cmd_i,
    input  logic                      ctrl_draw_take_i,
    input  logic                      ctrl_draw_word_en_i,
    input  logic          [WordW-1:0] capture_draw_word_i,
    output logic                      draw_ctrl_fill_o,
    output logic                      draw_ctrl_flop_en_o,
    output dpk_strm_t                 prng_draw_strm0_o,
    output dpk_strm_t                 prng_draw_strm1_o,
    input  logic                      draw_prng_ready_i
);

  localparam int unsigned SlotW = $clog2(DrawMaxWords);

  typedef logic [DrawMaxWords-1:0][WordW-1:0] buffer_t;

  draw_mode_e mode_d, mode_q;
  logic [DrawIndexW-1:0] words_d, words_q;
  logic secret_d, secret_q;
  logic [DrawFillW-1:0] fill_d, fill_q;
  logic [DrawIndexW-1:0] left_d, left_q;
  buffer_t share0_q, share1_q;
  logic [DrawFillW-1:0] fill_total;
  logic fill_share1;
  logic fill_spacer;
  logic start, beat_valid, beat_take;
  logic [ DrawFillW-1:0] fill_slot;
  logic [DrawIndexW-1:0] emit_slot;
  logic [DrawMaxWords-1:0] share0_open, share1_open, slot_wipe;
  logic ctrl_en;

  assign start = ctrl_draw_en_i && seq_prng_draw_start_i && (mode_q == DrawIdle);
  assign beat_valid = ctrl_draw_en_i && (mode_q == DrawEmit);
  assign beat_take = beat_valid && draw_prng_ready_i;
  // a secret takes its share-0 words, one spacer word and its share-1 words, so share 0 word j
  // and share 1 word j are never adjacent entropy words, also for a one-word secret
  assign fill_total = secret_q ? {words_q, 1'b1} : DrawFillW'(words_q);
  assign fill_spacer = secret_q && (fill_q == DrawFillW'(words_q));
  assign fill_share1 = secret_q && (fill_q > DrawFillW'(words_q));

  // command and counters
  always_comb begin
    mode_d   = mode_q;
    words_d  = words_q;
    secret_d = secret_q;
    fill_d   = fill_q;
    left_d   = left_q;
    if (ctrl_draw_clear_i) begin
      mode_d   = DrawIdle;
      words_d  = '0;
      secret_d = 1'b0;
      fill_d   = '0;
      left_d   = '0;
    end else if (start) begin
      mode_d   = DrawFill;
      words_d  = seq_prng_draw_cmd_i.words;
      secret_d = seq_prng_draw_cmd_i.secret;
      fill_d   = '0;
    end else if (ctrl_draw_word_en_i) begin
      fill_d = fill_q + 1'b1;
      if (fill_d == fill_total) begin
        mode_d = DrawEmit;
        left_d = words_q;
      end
    end else if (beat_take) begin
      left_d = left_q - 1'b1;
      if (left_q == DrawIndexW'(1)) begin
        mode_d = DrawIdle;
        fill_d = '0;
      end
    end
  end

  assign ctrl_en = ctrl_draw_clear_i || start || ctrl_draw_word_en_i || beat_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q   <= DrawIdle;
      words_q  <= '0;
      secret_q <= 1'b0;
      fill_q   <= '0;
      left_q   <= '0;
    end else if (ctrl_en) begin
      mode_q   <= mode_d;
      words_q  <= words_d;
      secret_q <= secret_d;
      fill_q   <= fill_d;
      left_q   <= left_d;
    end
  end

  // The capture bus carries share 0, a spacer and share 1 of a secret in turn, so no slot input
  // may also see another slot. Each slot therefore sits on its own clock gate with the bus straight
  // on its data input. Its gate opens in the cycle after a word is taken for it, while the bus
  // holds that word, and on a wipe, which zeroes the slot one cycle after a clear or its beat.
  assign fill_slot = fill_share1 ? fill_q - DrawFillW'(words_q) - 1'b1 : fill_q;
  assign emit_slot = words_q - left_q;

  always_comb begin
    share0_open = '0;
    share1_open = '0;
    slot_wipe   = '0;
    for (int j = 0; j < DrawMaxWords; j++) begin
      if (ctrl_draw_take_i && !fill_spacer && (fill_slot == DrawFillW'(j))) begin
        share0_open[j] = !fill_share1;
        share1_open[j] = fill_share1;
      end
      slot_wipe[j] = ctrl_draw_clear_i || (beat_take && (emit_slot == DrawIndexW'(j)));
    end
  end

  for (genvar j = 0; j < DrawMaxWords; j++) begin : g_slot
    dpk_prng_draw_slot u_share0 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .open_i(share0_open[j]),
        .wipe_i(slot_wipe[j]),
        .data_i(capture_draw_word_i),
        .data_o(share0_q[j])
    );

    dpk_prng_draw_slot u_share1 (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .open_i(share1_open[j]),
        .wipe_i(slot_wipe[j]),
        .data_i(capture_draw_word_i),
        .data_o(share1_q[j])
    );
  end

  // output beats
  always_comb begin
    prng_draw_strm0_o = '0;
    prng_draw_strm1_o = '0;
    if (beat_valid) begin
      prng_draw_strm0_o.valid = 1'b1;
      prng_draw_strm0_o.last  = (left_q == DrawIndexW'(1));
      prng_draw_strm0_o.strb  = '1;
      prng_draw_strm0_o.data  = share0_q[emit_slot[SlotW-1:0]];
      prng_draw_strm1_o.valid = 1'b1;
      prng_draw_strm1_o.last  = (left_q == DrawIndexW'(1));
      prng_draw_strm1_o.strb  = '1;
      prng_draw_strm1_o.data  = share1_q[emit_slot[SlotW-1:0]];
    end
  end

  assign draw_ctrl_fill_o = (mode_q == DrawFill);
  assign draw_ctrl_flop_en_o = ctrl_en || (share0_open != '0) || (share1_open != '0)
      || (slot_wipe != '0);

endmodule
