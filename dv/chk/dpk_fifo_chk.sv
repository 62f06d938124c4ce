module dpk_fifo_chk #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned Width  = 64,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              in_valid_i,
    input logic              in_ready_o,
    input logic [ Width-1:0] in_data_i,
    input logic              out_valid_o,
    input logic              out_ready_i,
    input logic [ Width-1:0] out_data_o,
    input logic [CountW-1:0] count_o
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  logic push, pop;
  logic [Width-1:0] shadow[$];

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // occupancy
  count_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) <= Depth);

  no_push_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_o == CountW'(Depth)) |-> !in_ready_o);

  no_pop_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_o == '0) |-> !out_valid_o);

  valid_follows_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_o != '0));

  // A reset between two ticks must end the attempt, but Verilator tests disable iff only at the
  // ticks and a gated clock may have none during the reset, so the reset is held until the next
  // tick and the check is skipped there.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  count_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> reset_seen_q || count_o == $past(
      count_o
  ) + CountW'($past(
      push
  )) - CountW'($past(
      pop
  )));

  cleared_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> count_o == '0);

  // data order against a shadow queue
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || clear_i) begin
      shadow.delete();
    end else begin
      if (pop) begin
        if (shadow.size() == 0) begin
          $error("dpk_fifo_chk: pop with an empty shadow queue");
        end else begin
          if (shadow[0] !== out_data_o) begin
            $error("dpk_fifo_chk: popped %h, expected %h", out_data_o, shadow[0]);
          end
          void'(shadow.pop_front());
        end
      end
      if (push) shadow.push_back(in_data_i);
    end
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_fifo dpk_fifo_chk #(
    .Depth(Depth),
    .Width(Width)
) u_fifo_chk (.*);
