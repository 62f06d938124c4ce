module dpk_route_align_fv
  import dpk_pkg::*;
(
    input logic                     clk_i,
    input logic                     en_in,
    input logic                     clear_in,
    input logic                     start_in,
    input logic      [         2:0] in_offset_in,
    input logic      [         2:0] out_offset_in,
    input logic      [ByteLenW-1:0] bytes_in,
    input dpk_strm_t                in_strm0_in,
    input dpk_strm_t                in_strm1_in,
    input logic                     out_ready_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic done, in_ready;
  dpk_strm_t out_strm0, out_strm1;

  dpk_route_align u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (en_in),
      .clear_i     (clear_in),
      .start_i     (start_in),
      .in_offset_i (in_offset_in),
      .out_offset_i(out_offset_in),
      .bytes_i     (bytes_in),
      .done_o      (done),
      .in_strm0_i  (in_strm0_in),
      .in_strm1_i  (in_strm1_in),
      .in_ready_o  (in_ready),
      .out_strm0_o (out_strm0),
      .out_strm1_o (out_strm1),
      .out_ready_i (out_ready_in)
  );

  // the word last offered and not taken, kept over any number of cycles with the enable low
  logic held_q;
  dpk_strm_t held0_q, held1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      held0_q <= '0;
      held1_q <= '0;
    end else if (en_in) begin
      held_q  <= out_strm0.valid && !out_ready_in && !clear_in;
      held0_q <= out_strm0;
      held1_q <= out_strm1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // withdrawn while the enable is low, and offered again unchanged unless a clear empties it
      if (!en_in) assert (!out_strm0.valid && !out_strm1.valid && !in_ready && !done);
      if (held_q && en_in && !clear_in) assert ((out_strm0 == held0_q) && (out_strm1 == held1_q));
    end
  end

  // a word withdrawn by the enable and offered again
  logic withdrawn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) withdrawn_q <= 1'b0;
    else withdrawn_q <= held_q && !en_in;
  end

  always @(posedge clk_i) begin
    if (rst_ni) cover (withdrawn_q && held_q && en_in && !clear_in && out_strm0.valid);
  end

endmodule
