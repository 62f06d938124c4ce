// the checker takes whole ports and reads only their valid fields
/* verilator lint_off UNUSEDSIGNAL */
module dpk_conv_chk
  import dpk_pkg::*;
  import dpk_conv_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              seq_conv_en_i,
    input logic              seq_conv_clear_i,
    input dpk_submodn_req_t  mul_conv_submodn_i,
    input logic              mul_conv_stall_i,
    input dpk_submodn_rsp_t  conv_mul_submodn_o,
    input logic              samp_conv_adv_i,
    input dpk_conv_b2a_in_t  samp_conv_b2a0_i,
    input dpk_conv_b2a_in_t  samp_conv_b2a1_i,
    input dpk_conv_b2a_out_t conv_samp_b2a0_o,
    input dpk_conv_b2a_out_t conv_samp_b2a1_o,
    input dpk_conv_red_in_t  samp_conv_red0_i,
    input dpk_conv_red_in_t  samp_conv_red1_i,
    input dpk_conv_red_out_t conv_samp_red0_o,
    input dpk_conv_red_out_t conv_samp_red1_o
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

  // requests by age in unstalled cycles, and the conversions started from them. A request taken
  // an odd number of cycles after one in flight waits one cycle, so that no adder serves two
  // conversions at once.
  logic submodn_adv;
  logic [SubModNLatency:1] request_age_q;
  logic [SubModNLatency:1] start_age_q;
  logic held_q;
  logic odd_in_flight;
  logic start_now;

  assign submodn_adv = seq_conv_en_i && !mul_conv_stall_i;

  always_comb begin
    odd_in_flight = 1'b0;
    for (int k = 1; k <= SubModNLatency - 2; k += 2) odd_in_flight |= start_age_q[k];
  end

  assign start_now = held_q || (mul_conv_submodn_i.valid && !odd_in_flight);

  // a clear empties the pipeline, so it empties the record of requests too
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_age_q <= '0;
      start_age_q <= '0;
      held_q <= 1'b0;
    end else if (seq_conv_en_i && seq_conv_clear_i) begin
      request_age_q <= '0;
      start_age_q <= '0;
      held_q <= 1'b0;
    end else if (submodn_adv) begin
      request_age_q <= {request_age_q[SubModNLatency-1:1], mul_conv_submodn_i.valid};
      start_age_q <= {start_age_q[SubModNLatency-1:1], start_now};
      held_q <= mul_conv_submodn_i.valid && odd_in_flight;
    end
  end

  // at most one request every second cycle
  submodn_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      submodn_adv && mul_conv_submodn_i.valid |-> !request_age_q[1]);

  // results come exactly the stated latency after their conversions start
  submodn_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      submodn_adv && !seq_conv_clear_i |=> reset_seen_q || conv_mul_submodn_o.valid == start_age_q[SubModNLatency]);

  // a request waits at most one cycle
  submodn_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      submodn_adv && !seq_conv_clear_i && mul_conv_submodn_i.valid |=>
      reset_seen_q || (start_age_q[1] || held_q));

  // both share domains move in step
  b2a_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      samp_conv_b2a0_i.valid == samp_conv_b2a1_i.valid);

  red_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      samp_conv_red0_i.valid == samp_conv_red1_i.valid);

  b2a_out_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      conv_samp_b2a0_o.valid == conv_samp_b2a1_o.valid);

  red_out_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      conv_samp_red0_o.valid == conv_samp_red1_o.valid);

  // nothing moves while the unit is disabled
  idle_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_conv_en_i |=> reset_seen_q || $stable(
      conv_mul_submodn_o
  ) && $stable(
      conv_samp_b2a0_o
  ) && $stable(
      conv_samp_b2a1_o
  ) && $stable(
      conv_samp_red0_o
  ) && $stable(
      conv_samp_red1_o
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dpk_conv dpk_conv_chk u_conv_chk (.*);
