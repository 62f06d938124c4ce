module dpk_prng_gate_chk
  import dpk_pkg::*;
  import dpk_prng_pkg::*;
(
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             ctrl_draw_clear_i,
    input logic                                             start,
    input dpk_draw_cmd_t                                    seq_prng_draw_cmd_i,
    input logic                                             ctrl_draw_take_i,
    input logic          [       WordW-1:0]                 capture_draw_word_i,
    input logic          [DrawMaxWords-1:0][1:0]            gate_load,
    input logic          [DrawMaxWords-1:0][1:0]            gate_wipe,
    input logic          [DrawMaxWords-1:0][1:0][WordW-1:0] slot_q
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

  localparam int unsigned Slots = 2 * DrawMaxWords;
  localparam int unsigned SlotW = $clog2(Slots);

  // owner of each entropy word of a draw, counted from the command alone: share 0 words, one
  // spacer, share 1 words
  logic [DrawIndexW-1:0] words_q;
  logic secret_q;
  logic [DrawFillW-1:0] taken_q;
  logic owner_valid_q;
  logic [SlotW-1:0] owner_q;
  logic take_owned;
  logic [SlotW-1:0] take_slot;

  always_comb begin
    take_owned = 1'b1;
    take_slot  = SlotW'(2 * taken_q);
    if (secret_q && (taken_q == DrawFillW'(words_q))) begin
      take_owned = 1'b0;
    end else if (secret_q && (taken_q > DrawFillW'(words_q))) begin
      take_slot = SlotW'(2 * (taken_q - DrawFillW'(words_q) - 1) + 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      secret_q <= 1'b0;
      taken_q <= '0;
      owner_valid_q <= 1'b0;
      owner_q <= '0;
    end else begin
      if (ctrl_draw_clear_i || start) begin
        words_q  <= ctrl_draw_clear_i ? '0 : seq_prng_draw_cmd_i.words;
        secret_q <= !ctrl_draw_clear_i && seq_prng_draw_cmd_i.secret;
        taken_q  <= '0;
      end else if (ctrl_draw_take_i) begin
        taken_q <= taken_q + 1'b1;
      end
      owner_valid_q <= ctrl_draw_take_i && take_owned;
      owner_q <= take_slot;
    end
  end

  for (genvar j = 0; j < DrawMaxWords; j++) begin : g_slot
    for (genvar s = 0; s < 2; s++) begin : g_share
      localparam logic [SlotW-1:0] Slot = SlotW'(2 * j + s);

      // a gate loads only while the capture bus is zero or holds the word taken for its slot
      a_gate_own_or_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        gate_load[j][s] |-> (capture_draw_word_i == '0) || (owner_valid_q && (owner_q == Slot)));

      // an open gate loads the bus, a closed one holds, and a wipe zeroes the slot a cycle later
      a_gate_load :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        gate_load[j][s] |=> reset_seen_q || slot_q[j][s] == $past(
          capture_draw_word_i
      ));
      a_gate_hold :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !gate_load[j][s] && !gate_wipe[j][s] |=> reset_seen_q || $stable(
          slot_q[j][s]
      ));
      a_gate_wipe :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        gate_wipe[j][s] |=> reset_seen_q || slot_q[j][s] == '0);
      a_clear_reaches :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctrl_draw_clear_i |=> ##1 (reset_seen_q || $past(
          reset_seen_q
      ) || slot_q[j][s] == '0));
    end
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
