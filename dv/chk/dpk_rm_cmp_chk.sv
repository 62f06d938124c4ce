module dpk_rm_cmp_chk
  import dpk_rm_pkg::*;
#(
    parameter int unsigned Level = 0,
    parameter int unsigned LiveW = live_width(Level)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic             clear_i,
    input logic             issue,
    input logic             pair_q,
    input logic [LiveW-1:0] left0_q,
    input logic [LiveW-1:0] left1_q,
    input logic             out_valid_o,
    input logic [ RecW-1:0] out_rec0_o,
    input logic [ RecW-1:0] out_rec1_o
);

  /* verilator lint_off SYNCASYNCNET */

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  level_zero_after_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> reset_seen_q || {
      pair_q, left0_q, left1_q, out_valid_o, out_rec0_o, out_rec1_o
  } == '0);

  // pairs come no closer than two records of the level below, which the held pair of the upper
  // levels relies on
  localparam int unsigned Spacing = 2 ** (Level + 1);

  logic [7:0] since_q;
  logic seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
      seen_q  <= 1'b0;
    end else if (clear_i) begin
      since_q <= '0;
      seen_q  <= 1'b0;
    end else if (en_i) begin
      if (issue) begin
        since_q <= 8'd1;
        seen_q  <= 1'b1;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  pair_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      en_i && !clear_i && issue && seen_q |-> since_q >= 8'(Spacing));

  // nothing leaves a level before a pair has entered it since reset or clear
  level_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seen_q |-> !out_valid_o);

  level_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && !clear_i |=> reset_seen_q || $stable(
      {pair_q, left0_q, left1_q, out_valid_o, out_rec0_o, out_rec1_o}
  ));

  // a winner record carries only the bits decided at its level
  out_width_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_rec0_o >> (LiveW + 1)) == '0 && (out_rec1_o >> (LiveW + 1)) == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_rm_cmp dpk_rm_cmp_chk #(.Level(Level)) u_cmp_chk (.*);
