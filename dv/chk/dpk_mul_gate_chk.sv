module dpk_mul_gate_chk
  import dpk_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 seq_mul_en_i,
    input logic                                 seq_mul_clear_i,
    input logic                                 ctrl_prep_start_i,
    input logic                                 ctrl_prep_go_i,
    input logic                                 insert,
    input dpk_submodn_rsp_t                     conv_mul_submodn_i,
    input logic             [         NW-1:0] result_q,
    input logic             [MaxLanes-1:0][1:0] gate_open,
    input logic             [MaxLanes-1:0][1:0][NW-1:0] share_q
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

  localparam int unsigned Slots = 2 * MaxLanes;
  localparam int unsigned SlotW = $clog2(Slots);

  // destination of the k-th result of a chunk, from the command alone: lanes in order, the second
  // vector's entry right after the first's
  logic wipe;
  logic [SlotW:0] taken_q;
  logic [SlotW-1:0] bus_slot;
  logic owner_valid_q;
  logic [SlotW-1:0] owner_q;

  assign wipe = seq_mul_en_i && (seq_mul_clear_i || ctrl_prep_start_i);
  assign bus_slot = insert ? taken_q[SlotW-1:0] : {taken_q[SlotW-2:0], 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (wipe) begin
      taken_q <= '0;
    end else if (ctrl_prep_go_i && conv_mul_submodn_i.valid) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  // owner of the value in the result copy, which follows the bus by one enabled cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      owner_q <= '0;
    end else if (seq_mul_en_i) begin
      owner_valid_q <= !seq_mul_clear_i && !ctrl_prep_start_i && conv_mul_submodn_i.valid;
      owner_q <= bus_slot;
    end
  end

  // the copy clears in the cycle of a clear, together with the unmasking register
  a_copy_clear_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wipe |=> reset_seen_q || result_q == '0);
  a_copy_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_q != '0 |-> owner_valid_q);

  for (genvar r = 0; r < MaxLanes; r++) begin : g_lane
    for (genvar f = 0; f < 2; f++) begin : g_share
      localparam logic [SlotW-1:0] Slot = SlotW'(2 * r + f);

      // a gate opens only while the copy is zero or carries the result meant for its register
      a_gate_own_or_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        gate_open[r][f] |-> (result_q == '0) || (owner_valid_q && (owner_q == Slot)));

      // an open gate loads the copy, a closed one holds
      a_gate_load :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        gate_open[r][f] |=> reset_seen_q || share_q[r][f] == $past(result_q));
      a_gate_hold :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !gate_open[r][f] |=> reset_seen_q || $stable(share_q[r][f]));

      // a clear reaches every share register one cycle after the copy, whatever the enable does
      a_clear_second :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        seq_mul_en_i && seq_mul_clear_i |=> (reset_seen_q || gate_open[r][f]) ##1
        (reset_seen_q || $past(reset_seen_q) || share_q[r][f] == '0));
    end
  end

endmodule
