module dpk_prng_health
  import dpk_pkg::*;
  import dpk_prng_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 ctrl_health_clear_i,
    input  logic                 ctrl_health_word_i,
    input  logic [    WordW-1:0] capture_health_word_i,
    input  logic [RunCountW-1:0] cfg_cutoff_i,
    output logic                 health_ctrl_fail_o
);

  logic [WordW-1:0] last_d, last_q;
  logic [RunCountW-1:0] run_d, run_q;
  logic [RunCountW-1:0] cutoff;
  logic compare;
  logic [WordW-1:0] previous;
  logic repeat_word;
  logic state_en;

  assign cutoff = (cfg_cutoff_i < RunCountW'(2)) ? RunCountW'(2) : cfg_cutoff_i;

  // the previous word reaches the comparator only while a word is checked, so that net returns to
  // zero between words. a spacer word separates the two shares of a secret draw, so every word is
  // compared with the one before it
  assign compare = ctrl_health_word_i && (run_q != '0);
  assign previous = compare ? last_q : '0;
  assign repeat_word = compare && (capture_health_word_i == previous);

  // the data input rests at zero, so it never holds one word while the next arrives
  always_comb begin
    last_d = '0;
    run_d  = run_q;
    if (ctrl_health_clear_i) begin
      last_d = '0;
      run_d  = '0;
    end else if (ctrl_health_word_i) begin
      last_d = capture_health_word_i;
      run_d  = repeat_word ? run_q + 1'b1 : RunCountW'(1);
    end
  end

  assign health_ctrl_fail_o = ctrl_health_word_i && !ctrl_health_clear_i && (run_d >= cutoff);
  assign state_en = ctrl_health_clear_i || ctrl_health_word_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
      run_q  <= '0;
    end else if (state_en) begin
      last_q <= last_d;
      run_q  <= run_d;
    end
  end

endmodule
