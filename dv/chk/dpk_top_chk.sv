module dpk_top_chk
  import dpk_pkg::*;
(
    input logic          clk_i,
    input logic          rst_n,
    input dpk_unit_vec_t seq_all_unit_en,
    input logic          keccak_prng_want,
    input logic          mul_prng_want,
    input logic          samp_prng_draw,
    input logic          rm_prng_draw,
    input logic          rs_prng_draw,
    input logic          cmp_prng_draw
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // the sampling field goes to one unit per draw, even while the decoder units run together
  logic [3:0] samp_field_draws;
  assign samp_field_draws = {samp_prng_draw, rm_prng_draw, rs_prng_draw, cmp_prng_draw};

  samp_field_one_draw_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(samp_field_draws));

  // a want only from an enabled unit
  keccak_want_enabled_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      keccak_prng_want |-> seq_all_unit_en[UnitKeccak]);

  mul_want_enabled_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      mul_prng_want |-> seq_all_unit_en[UnitMul]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_top dpk_top_chk u_top_chk (.*);

// Once the comparator's enable falls between the start of a key command and its done, the sequencer
// enables the unit again only with its clear, which its formal proof assumes.
module dpk_top_key_chk
  import dpk_pkg::*;
(
    input logic         clk_i,
    input logic         rst_n,
    input logic         cmp_en,
    input logic         cmp_clear,
    input logic         cmp_start,
    input dpk_cmp_cmd_t cmp_cmd,
    input logic         cmp_done,
    input logic         key_valid,
    input logic         key_step
);

  logic key_open_q, stopped_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      key_open_q <= 1'b0;
      stopped_q  <= 1'b0;
    end else if (cmp_en && cmp_clear) begin
      key_open_q <= 1'b0;
      stopped_q  <= 1'b0;
    end else if (cmp_en && cmp_start) begin
      key_open_q <= (cmp_cmd.mode == CmpKeyOut) || (cmp_cmd.mode == CmpKeyLoad);
    end else begin
      if (cmp_done) key_open_q <= 1'b0;
      if (key_open_q && !cmp_en) stopped_q <= 1'b1;
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  key_reenable_clears_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) stopped_q && cmp_en |-> cmp_clear);

  // the key port is driven only while the sequencer runs its key-port step
  key_port_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) key_valid |-> cmp_en && key_step);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_top dpk_top_key_chk u_top_key_chk (
    .clk_i    (clk_i),
    .rst_n    (rst_n),
    .cmp_en   (seq_all_unit_en[dpk_pkg::UnitCmp]),
    .cmp_clear(seq_all_clear[dpk_pkg::UnitCmp]),
    .cmp_start(seq_all_start[dpk_pkg::UnitCmp]),
    .cmp_cmd  (seq_cmp_cmd),
    .cmp_done (all_seq_done[dpk_pkg::UnitCmp]),
    .key_valid(key_valid_o),
    .key_step (u_seq.step_q.key_cond == dpk_seq_pkg::KeyToPort)
);

// The byte aligner's transfer ends within its step. While it is busy or holds a word, the route
// stays enabled and the step goes on, except when the job stops, and the clear after the drain
// then empties it.
module dpk_top_route_chk (
    input logic clk_i,
    input logic rst_n,
    input logic route_en,
    input logic align_busy,
    input logic align_word,
    input logic seq_step_end,
    input logic seq_stop
);

  /* verilator lint_off SYNCASYNCNET */

  align_within_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) align_busy || align_word |->
      seq_stop || (route_en && !seq_step_end));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_top dpk_top_route_chk u_top_route_chk (
    .clk_i       (clk_i),
    .rst_n       (rst_n),
    .route_en    (seq_all_unit_en[dpk_pkg::UnitRoute]),
    .align_busy  (u_route.u_align.busy_q),
    .align_word  (u_route.u_align.out0_q.valid),
    .seq_step_end(u_seq.pc_en),
    .seq_stop    (u_seq.stop_q)
);
