module dpk_p5_chk
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             seq_mul_en_i,
    input logic             seq_mul_clear_i,
    input logic             ctrl_branch_lane_i,
    input logic             ctrl_branch_advance_i,
    input logic             ctrl_branch_insert_i,
    input logic [ PosW-1:0] ctrl_branch_insert_pos_i,
    input logic [   NW-1:0] entry_pos,
    input logic             entry_insert,
    input logic             entry_dummy,
    input logic             stage_en,
    input logic [WordW-1:0] onehot,
    input logic [WordW-1:0] mask_branch_word_i,
    input logic [WordW-1:0] insert_q,
    input logic [WordW-1:0] extract_word,
    input logic [WordW-1:0] out_q,
    input logic             lane_enable
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  logic update;

  assign update = stage_en && !seq_mul_clear_i;

  // insertion and output registers move on every advance of an active lane
  a_stage_every_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_en == (seq_mul_en_i && (seq_mul_clear_i
                 || (ctrl_branch_lane_i && ctrl_branch_advance_i))));

  // the one-hot word is masked and registered before it meets the dense word
  a_insert_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update |=> reset_seen_q || insert_q == $past(
      onehot ^ mask_branch_word_i
  ));
  a_data_meets_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update |=> reset_seen_q || out_q == $past(
      extract_word ^ insert_q
  ));

  // an unused lane has no register enabled but by a clear
  a_lane_no_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ctrl_branch_lane_i && !seq_mul_clear_i |-> !lane_enable);

  // one bit at most, at the word and bit of pos, never for a dummy entry
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(onehot));
  a_onehot_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    onehot != '0 |-> entry_insert && !entry_dummy
                     && (onehot == (WordW'(1) << entry_pos[BitW-1:0]))
                     && ctrl_branch_insert_i && (ctrl_branch_insert_pos_i == entry_pos[NW-1:BitW]));

endmodule
