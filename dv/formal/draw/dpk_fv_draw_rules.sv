module dpk_fv_draw_rules #(
    parameter int unsigned HeldW = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             draw_i,
    input  logic             valid_i,
    input  logic             allowed_i,
    input  logic             need_i,
    input  logic             stall_i,
    input  logic [HeldW-1:0] held_i,
    output logic             stall_q_o
);

  // previous cycle
  logic [HeldW-1:0] held_q;

  always @(posedge clk_i) begin
    stall_q_o <= rst_ni && stall_i;
    held_q    <= held_i;
  end

  always @(*) begin
    if (rst_ni) begin
      // a draw only from a valid offer, while the unit may take it
      if (draw_i) assert (valid_i && allowed_i);

      // an offer that is needed is drawn at once
      if (need_i && valid_i) assert (draw_i);

      // the wait holds every register the draw would feed or advance
      if (stall_q_o) assert (held_i == held_q);
    end
  end

endmodule
