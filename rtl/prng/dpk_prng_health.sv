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

  // Consecutive words alternate between two registers, so no flop ever moves from one share of a
  // drawn secret straight to the other.
  logic [1:0][WordW-1:0] last_d, last_q;
  logic parity_d, parity_q;
  logic [RunCountW-1:0] run_d, run_q;
  logic [RunCountW-1:0] cutoff;
  logic                 repeat_word;
  logic                 state_en;

  assign cutoff = (cfg_cutoff_i < RunCountW'(2)) ? RunCountW'(2) : cfg_cutoff_i;
  assign repeat_word = (run_q != '0) && (capture_health_word_i == last_q[!parity_q]);

  always_comb begin
    last_d   = last_q;
    parity_d = parity_q;
    run_d    = run_q;
    if (ctrl_health_clear_i) begin
      last_d   = '0;
      parity_d = 1'b0;
      run_d    = '0;
    end else if (ctrl_health_word_i) begin
      last_d[parity_q] = capture_health_word_i;
      parity_d = !parity_q;
      run_d = repeat_word ? run_q + 1'b1 : RunCountW'(1);
    end
  end

  assign health_ctrl_fail_o = ctrl_health_word_i && !ctrl_health_clear_i && (run_d >= cutoff);
  assign state_en = ctrl_health_clear_i || ctrl_health_word_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= '0;
      parity_q <= 1'b0;
      run_q    <= '0;
    end else if (state_en) begin
      last_q   <= last_d;
      parity_q <= parity_d;
      run_q    <= run_d;
    end
  end

endmodule
