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
    input  logic                      ctrl_draw_word_en_i,
    input  logic          [WordW-1:0] capture_draw_word_i,
    output logic                      draw_ctrl_fill_o,
    output logic                      draw_ctrl_flop_en_o,
    output dpk_strm_t                 prng_draw_strm0_o,
    output dpk_strm_t                 prng_draw_strm1_o,
    input  logic                      draw_prng_ready_i
);

  typedef logic [DrawMaxWords-1:0][WordW-1:0] buffer_t;

  draw_mode_e mode_d, mode_q;
  logic [DrawIndexW-1:0] words_d, words_q;
  logic secret_d, secret_q;
  logic [DrawIndexW-1:0] fill_d, fill_q;
  logic [DrawIndexW-1:0] left_d, left_q;
  buffer_t share0_d, share0_q;
  buffer_t share1_d, share1_q;
  logic [DrawIndexW-1:0] fill_total;
  logic fill_share1;
  logic start, beat_valid, beat_take;
  logic ctrl_en, share0_en, share1_en;

  assign start = ctrl_draw_en_i && seq_prng_draw_start_i && (mode_q == DrawIdle);
  assign beat_valid = ctrl_draw_en_i && (mode_q == DrawEmit);
  assign beat_take = beat_valid && draw_prng_ready_i;
  assign fill_total = secret_q ? DrawIndexW'({words_q, 1'b0}) : words_q;
  assign fill_share1 = (fill_q >= words_q);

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

  // share buffers, written by index and read from word 0
  always_comb begin
    share0_d = share0_q;
    share1_d = share1_q;
    if (ctrl_draw_clear_i) begin
      share0_d = '0;
      share1_d = '0;
    end else if (ctrl_draw_word_en_i) begin
      if (fill_share1) share1_d[fill_q-words_q] = capture_draw_word_i;
      else share0_d[fill_q] = capture_draw_word_i;
    end else if (beat_take) begin
      share0_d = share0_q >> WordW;
      share1_d = share1_q >> WordW;
    end
  end

  assign share0_en = ctrl_draw_clear_i || (ctrl_draw_word_en_i && !fill_share1) || beat_take;
  assign share1_en = ctrl_draw_clear_i || (ctrl_draw_word_en_i && fill_share1) || beat_take;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) share0_q <= '0;
    else if (share0_en) share0_q <= share0_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) share1_q <= '0;
    else if (share1_en) share1_q <= share1_d;
  end

  // output beats
  always_comb begin
    prng_draw_strm0_o = '0;
    prng_draw_strm1_o = '0;
    if (beat_valid) begin
      prng_draw_strm0_o.valid = 1'b1;
      prng_draw_strm0_o.last  = (left_q == DrawIndexW'(1));
      prng_draw_strm0_o.strb  = '1;
      prng_draw_strm0_o.data  = share0_q[0];
      prng_draw_strm1_o.valid = 1'b1;
      prng_draw_strm1_o.last  = (left_q == DrawIndexW'(1));
      prng_draw_strm1_o.strb  = '1;
      prng_draw_strm1_o.data  = share1_q[0];
    end
  end

  assign draw_ctrl_fill_o = (mode_q == DrawFill);
  assign draw_ctrl_flop_en_o = ctrl_en || share0_en || share1_en;

endmodule
