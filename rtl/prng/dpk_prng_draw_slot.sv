module dpk_prng_draw_slot
  import dpk_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             open_i,
    input  logic             wipe_i,
    input  logic [WordW-1:0] data_i,
    output logic [WordW-1:0] data_o
);

  // gate enable and wipe from flops, so the gated clock never glitches
  logic open_q, wipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      wipe_q <= 1'b0;
    end else begin
      open_q <= open_i || wipe_i;
      wipe_q <= wipe_i;
    end
  end

  logic gated_clk;

  dpk_clk_gate u_gate (
      .clk_i,
      .en_i (open_q),
      .clk_o(gated_clk)
  );

  // no enable and no hold multiplexer, only the wipe ands the capture bus
  logic [WordW-1:0] data_q;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) data_q <= '0;
    else data_q <= wipe_q ? '0 : data_i;
  end

  assign data_o = data_q;

endmodule
