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

  logic [PWidth-1:0] addend_q, product_q;
  logic [BWidth-1:0] bits_q;
  logic [CountW-1:0] count_q;
  logic busy_q, step;

  assign step = busy_q;

  // one multiplier bit per cycle, lsb first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addend_q <= '0;
      bits_q   <= '0;
    end else if (start_i) begin
      addend_q <= PWidth'(a_i);
      bits_q   <= b_i;
    end else if (step) begin
      addend_q <= addend_q << 1;
      bits_q   <= bits_q >> 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) product_q <= '0;
    else if (start_i) product_q <= '0;
    else if (step && bits_q[0]) product_q <= product_q + addend_q;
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
