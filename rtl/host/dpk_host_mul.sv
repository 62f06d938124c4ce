module dpk_host_mul #(
    parameter  int unsigned AWidth = 24,
    parameter  int unsigned BWidth = 16,
    localparam int unsigned PWidth = AWidth + BWidth,
    localparam int unsigned CountW = $clog2(BWidth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              start_i,
    input  logic [AWidth-1:0] a_i,
    input  logic [BWidth-1:0] b_i,
    output logic              busy_o,
    output logic [PWidth-1:0] product_o
);

  logic [AWidth-1:0] a_q;
  logic [BWidth-1:0] bits_q;
  logic [PWidth-1:0] product_q;
  logic [  AWidth:0] sum;
  logic [CountW-1:0] count_q;
  logic busy_q, step;

  assign step = busy_q;

  // one multiplier bit per cycle, lsb first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q    <= '0;
      bits_q <= '0;
    end else if (start_i) begin
      a_q    <= a_i;
      bits_q <= b_i;
    end else if (step) begin
      bits_q <= bits_q >> 1;
    end
  end

  // The partial product shifts right past a fixed multiplicand, so the adder is AWidth + 1 bits wide
  // instead of PWidth.
  assign sum = {1'b0, product_q[PWidth-1:BWidth]} + (bits_q[0] ? {1'b0, a_q} : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) product_q <= '0;
    else if (start_i) product_q <= '0;
    else if (step) product_q <= {sum, product_q[BWidth-1:1]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else if (start_i) count_q <= CountW'(BWidth);
    else if (step) count_q <= count_q - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= 1'b0;
    else if (start_i || (step && count_q == CountW'(1))) busy_q <= start_i;
  end

  assign busy_o = busy_q;
  assign product_o = product_q;

endmodule
