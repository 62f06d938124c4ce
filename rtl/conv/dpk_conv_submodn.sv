module dpk_conv_submodn #(
    parameter  int unsigned Width   = 16,
    localparam int unsigned RandW   = Width + 1,
    localparam int unsigned Latency = 4 * Width + 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             clear_i,
    input  logic [Width-1:0] n_i,
    input  logic             req_valid_i,
    input  logic [Width-1:0] req_share0_i,
    input  logic [Width-1:0] req_share1_i,
    input  logic [Width-1:0] req_sa1_i,
    input  logic [RandW-1:0] rand_i,
    output logic             rsp_valid_o,
    output logic [Width-1:0] rsp_sa0_o
);

  localparam int unsigned Pass2Start = 2 * Width + 1;


  // request validity by age
  logic [Latency-1:1] valid_age_q;

  // the pipeline only moves while a conversion is in flight
  logic busy, step_en;
  logic result_valid_q, sa0_valid_q;
  logic hold_valid_q;

  assign busy = req_valid_i || hold_valid_q || (valid_age_q != '0) || result_valid_q || sa0_valid_q;
  assign step_en = en_i && busy;

  // admission. Each adder is used at age 2i by the first pass and at age Pass2Start + 2i by the
  // second, so a request taken at an odd distance from one in flight could meet its second pass.
  // Such a request waits one cycle in the hold register, which keeps every pair in flight an even
  // number of cycles apart.
  logic [Latency-2:1] odd_ages;
  logic clash;
  logic take_new, take_held, hold_load;
  logic [Width-1:0] hold_share0_q, hold_share1_q, hold_sa1_q;
  logic hold_en;

  for (genvar k = 1; k <= Latency - 2; k++) begin : g_odd
    assign odd_ages[k] = (k % 2 == 1) && valid_age_q[k];
  end

  assign clash     = (odd_ages != '0);
  assign take_held = hold_valid_q;
  assign hold_load = req_valid_i && (clash || hold_valid_q);
  assign take_new  = req_valid_i && !hold_load;
  assign hold_en   = step_en || clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q  <= 1'b0;
      hold_share0_q <= '0;
      hold_share1_q <= '0;
      hold_sa1_q    <= '0;
    end else if (hold_en) begin
      hold_valid_q  <= !clear_i && hold_load;
      hold_share0_q <= (clear_i || !hold_load) ? '0 : req_share0_i;
      hold_share1_q <= (clear_i || !hold_load) ? '0 : req_share1_i;
      hold_sa1_q    <= (clear_i || !hold_load) ? '0 : req_sa1_i;
    end
  end

  logic [Latency-1:0] valid_age;
  logic start;

  assign start = take_new || take_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_age_q <= '0;
    else if (step_en || clear_i) valid_age_q <= clear_i ? '0 : valid_age[Latency-2:0];
  end

  assign valid_age = {valid_age_q, start};

  // gated request
  logic [Width-1:0] in_share0, in_share1, in_sub;

  always_comb begin
    in_share0 = '0;
    in_share1 = '0;
    in_sub    = '0;
    if (take_held) begin
      in_share0 = hold_share0_q;
      in_share1 = hold_share1_q;
      in_sub    = ~hold_sa1_q;
    end else if (take_new) begin
      in_share0 = req_share0_i;
      in_share1 = req_share1_i;
      in_sub    = ~req_sa1_i;
    end
  end

  // borrow of the subtraction, delayed to each bit of the second pass
  logic borrow0, borrow1;
  logic [2*Width-2:0] borrow0_q, borrow1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      borrow0_q <= '0;
      borrow1_q <= '0;
    end else if (step_en || clear_i) begin
      borrow0_q <= clear_i ? '0 : {borrow0_q[2*Width-3:0], borrow0};
      borrow1_q <= clear_i ? '0 : {borrow1_q[2*Width-3:0], borrow1};
    end
  end

  logic [Width:0] carry0, carry1;
  logic [Width-1:0] sum0, sum1;

  for (genvar i = 0; i < Width; i++) begin : g_bit
    logic sub_x0, sub_x1, sub_y0, add_x0, add_x1;
    logic x0, x1, y0, y1, c0, c1;
    logic carry0_d1_q, carry1_d1_q, carry0_d2_q, carry1_d2_q;
    logic ga0, ga1, gb0, gb1, gq0, gq1;
    logic pass2;

    // first pass operands
    dpk_conv_delay #(
        .Width(1),
        .Depth(2 * i)
    ) u_sub_x0 (
        .clk_i,
        .rst_ni,
        .en_i  (step_en),
        .clear_i,
        .data_i(in_share0[i]),
        .data_o(sub_x0)
    );

    dpk_conv_delay #(
        .Width(1),
        .Depth(2 * i)
    ) u_sub_x1 (
        .clk_i,
        .rst_ni,
        .en_i  (step_en),
        .clear_i,
        .data_i(in_share1[i]),
        .data_o(sub_x1)
    );

    dpk_conv_delay #(
        .Width(1),
        .Depth(2 * i)
    ) u_sub_y (
        .clk_i,
        .rst_ni,
        .en_i  (step_en),
        .clear_i,
        .data_i(in_sub[i]),
        .data_o(sub_y0)
    );

    // second pass operands
    dpk_conv_delay #(
        .Width(1),
        .Depth(2 * Width)
    ) u_add_x0 (
        .clk_i,
        .rst_ni,
        .en_i  (step_en),
        .clear_i,
        .data_i(sum0[i]),
        .data_o(add_x0)
    );

    dpk_conv_delay #(
        .Width(1),
        .Depth(2 * Width)
    ) u_add_x1 (
        .clk_i,
        .rst_ni,
        .en_i  (step_en),
        .clear_i,
        .data_i(sum1[i]),
        .data_o(add_x1)
    );

    assign pass2 = valid_age[Pass2Start+2*i];
    assign x0 = pass2 ? add_x0 : sub_x0;
    assign x1 = pass2 ? add_x1 : sub_x1;
    assign y0 = pass2 ? n_i[i] & borrow0_q[2*i] : sub_y0;
    assign y1 = pass2 && n_i[i] && borrow1_q[2*i];

    // the first pass adds one as its carry in
    if (i == 0) begin : g_first
      assign c0 = !pass2;
      assign c1 = 1'b0;
    end else begin : g_chain
      assign c0 = carry0[i];
      assign c1 = carry1[i];
    end

    // carry = ((x ^ c) & (y ^ c)) ^ c
    dpk_hpc1_and #(
        .Width(1)
    ) u_and (
        .clk_i,
        .rst_ni,
        .en_i(step_en),
        .clear_i,
        .a0_i(x0 ^ c0),
        .a1_i(x1 ^ c1),
        .b0_i(y0 ^ c0),
        .b1_i(y1 ^ c1),
        .ref_rand_i(rand_i[i]),
        .mul_rand_i(rand_i[Width]),
        .a0_o(ga0),
        .a1_o(ga1),
        .b0_o(gb0),
        .b1_o(gb1),
        .q0_o(gq0),
        .q1_o(gq1)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        carry0_d1_q <= 1'b0;
        carry1_d1_q <= 1'b0;
        carry0_d2_q <= 1'b0;
        carry1_d2_q <= 1'b0;
      end else if (step_en || clear_i) begin
        carry0_d1_q <= !clear_i && c0;
        carry1_d1_q <= !clear_i && c1;
        carry0_d2_q <= !clear_i && carry0_d1_q;
        carry1_d2_q <= !clear_i && carry1_d1_q;
      end
    end

    assign carry0[i+1] = gq0 ^ carry0_d2_q;
    assign carry1[i+1] = gq1 ^ carry1_d2_q;

    // the sum is taken from the refreshed operand, so each share carries fresh randomness
    assign sum0[i] = ga0 ^ gb0 ^ carry0_d1_q;
    assign sum1[i] = ga1 ^ gb1 ^ carry1_d1_q;
  end

  assign carry0[0] = 1'b0;
  assign carry1[0] = 1'b0;
  assign borrow0   = ~carry0[Width];
  assign borrow1   = carry1[Width];

  // align the second pass sums
  logic [Width-1:0] res0, res1;

  for (genvar i = 0; i < Width; i++) begin : g_align
    dpk_conv_delay #(
        .Width(1),
        .Depth(2 * (Width - 1 - i))
    ) u_res0 (
        .clk_i,
        .rst_ni,
        .en_i  (step_en),
        .clear_i,
        .data_i(sum0[i]),
        .data_o(res0[i])
    );

    dpk_conv_delay #(
        .Width(1),
        .Depth(2 * (Width - 1 - i))
    ) u_res1 (
        .clk_i,
        .rst_ni,
        .en_i  (step_en),
        .clear_i,
        .data_i(sum1[i]),
        .data_o(res1[i])
    );
  end

  // unmasking inputs, zero between conversions
  logic [Width-1:0] result0_q, result1_q;
  logic result_valid;

  assign result_valid = valid_age[Latency-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result0_q <= '0;
      result1_q <= '0;
      result_valid_q <= 1'b0;
    end else if (step_en || clear_i) begin
      result0_q <= (clear_i || !result_valid) ? '0 : res0;
      result1_q <= (clear_i || !result_valid) ? '0 : res1;
      result_valid_q <= !clear_i && result_valid;
    end
  end

  // unmasking
  logic [Width-1:0] sa0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sa0_q <= '0;
      sa0_valid_q <= 1'b0;
    end else if (step_en || clear_i) begin
      sa0_q <= (clear_i || !result_valid_q) ? '0 : result0_q ^ result1_q;
      sa0_valid_q <= !clear_i && result_valid_q;
    end
  end

  assign rsp_valid_o = sa0_valid_q;
  assign rsp_sa0_o   = sa0_q;

endmodule
