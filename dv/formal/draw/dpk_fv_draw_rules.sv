module dpk_fv_draw_rules #(
    parameter int unsigned HeldW   = 1,
    parameter bit          HasWant = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             draw_i,
    input  logic             valid_i,
    input  logic             allowed_i,
    input  logic             need_i,
    input  logic             stall_i,
    input  logic [HeldW-1:0] held_i,
    input  logic             want_i = 1'b0,
    output logic             stall_q_o
);

  // previous cycle
  logic [HeldW-1:0] held_q;
  logic want_q, unmet_q;

  always @(posedge clk_i) begin
    stall_q_o <= rst_ni && stall_i;
    held_q    <= held_i;
    want_q    <= want_i;
    unmet_q   <= rst_ni && want_i && !valid_i;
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

  if (HasWant) begin : g_want
    always @(*) begin
      if (rst_ni) begin
        // stands for the PRNG's own bound, proved and asserted on its side
        if (unmet_q) assume (valid_i);

        // the want is the need, and a draw is a want that meets an offer
        assert (want_i == need_i);
        if (!allowed_i) assert (!want_i);
        assert (draw_i == (want_i && valid_i));

        // an unmet want is drawn in the next cycle while the unit goes on
        if (stall_q_o && want_q && allowed_i) assert (draw_i);
      end
    end

    always @(*) begin
      if (rst_ni) cover (stall_q_o && want_q && draw_i);
    end
  end

endmodule
