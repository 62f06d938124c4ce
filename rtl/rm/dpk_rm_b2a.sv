module dpk_rm_b2a #(
    parameter  int unsigned Width = 15,
    localparam int unsigned RandW = 2 * Width
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             clear_i,
    input  logic             bit0_i,
    input  logic             bit1_i,
    input  logic [RandW-1:0] rand_i,
    output logic [Width-1:0] arith0_o,
    output logic [Width-1:0] arith1_o
);

  // share 1 keeps the mask r and share 0 becomes x - r. Share 1 offers x1 - r and 1 - x1 - r, and
  // share 0 picks one with x0 through a masked multiplexer.
  logic [Width-1:0] mask, pick0, pick1, pick_diff;
  logic flop_en;

  assign flop_en = en_i || clear_i;
  assign mask = rand_i[Width-1:0];
  assign pick0 = Width'(bit1_i) - mask;
  assign pick1 = Width'(!bit1_i) - mask;

  // the difference of the two offers depends on the mask alone
  assign pick_diff = pick0 ^ pick1;

  logic [Width-1:0] pick0_s1, pick0_s2, mask_s1, mask_s2, mask_s3;
  logic bit0_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick0_s1 <= '0;
      pick0_s2 <= '0;
      mask_s1  <= '0;
      mask_s2  <= '0;
      mask_s3  <= '0;
      bit0_s1  <= 1'b0;
    end else if (flop_en) begin
      pick0_s1 <= clear_i ? '0 : pick0;
      pick0_s2 <= clear_i ? '0 : pick0_s1;
      mask_s1  <= clear_i ? '0 : mask;
      mask_s2  <= clear_i ? '0 : mask_s1;
      mask_s3  <= clear_i ? '0 : mask_s2;
      bit0_s1  <= !clear_i && bit0_i;
    end
  end

  // select term x0 & (pick0 ^ pick1), shared
  logic [Width-1:0] select0_s2, select1_s2;

  dpk_hpc2_and #(
      .Width(Width)
  ) u_select (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .a0_i  ({Width{bit0_s1}}),
      .a1_i  ('0),
      .b0_i  ('0),
      .b1_i  (pick_diff),
      .rand_i(rand_i[RandW-1:Width]),
      .q0_o  (select0_s2),
      .q1_o  (select1_s2)
  );

  // share 1 folds its offer into its select share before the opening
  logic [Width-1:0] select0_s3, offer_s3, arith0_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select0_s3 <= '0;
      offer_s3   <= '0;
      arith0_s4  <= '0;
    end else if (flop_en) begin
      select0_s3 <= clear_i ? '0 : select0_s2;
      offer_s3   <= clear_i ? '0 : select1_s2 ^ pick0_s2;
      arith0_s4  <= clear_i ? '0 : select0_s3 ^ offer_s3;
    end
  end

  logic [Width-1:0] arith1_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) arith1_s4 <= '0;
    else if (flop_en) arith1_s4 <= clear_i ? '0 : mask_s3;
  end

  assign arith0_o = arith0_s4;
  assign arith1_o = arith1_s4;

endmodule
