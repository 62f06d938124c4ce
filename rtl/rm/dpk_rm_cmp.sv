module dpk_rm_cmp
  import dpk_rm_pkg::*;
#(
    parameter  int unsigned Level = 0,
    localparam int unsigned LiveW = live_width(Level),
    localparam int unsigned RandW = cmp_rand_width(Level)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             clear_i,
    input  logic             in_valid_i,
    input  logic [ RecW-1:0] in_rec0_i,
    input  logic [ RecW-1:0] in_rec1_i,
    input  logic [RandW-1:0] rand_i,
    output logic             out_valid_o,
    output logic [ RecW-1:0] out_rec0_o,
    output logic [ RecW-1:0] out_rec1_o
);

  // records arrive in index order, so the held one is the left entry and wins ties
  logic flop_en;
  logic pair_q;
  logic [LiveW-1:0] left0_q, left1_q;
  logic issue;

  assign flop_en = en_i || clear_i;
  assign issue   = in_valid_i && pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q  <= 1'b0;
      left0_q <= '0;
      left1_q <= '0;
    end else if (flop_en) begin
      if (clear_i) begin
        pair_q  <= 1'b0;
        left0_q <= '0;
        left1_q <= '0;
      end else if (in_valid_i) begin
        pair_q  <= !pair_q;
        left0_q <= pair_q ? '0 : in_rec0_i[LiveW-1:0];
        left1_q <= pair_q ? '0 : in_rec1_i[LiveW-1:0];
      end
    end
  end

  logic [LiveW-1:0] right0, right1;

  assign right0 = issue ? in_rec0_i[LiveW-1:0] : '0;
  assign right1 = issue ? in_rec1_i[LiveW-1:0] : '0;

  // left magnitude minus right magnitude, whose carry out is set when the left one is not smaller
  logic [MagW-1:0] left_mag0, left_mag1, right_mag0, right_mag1;
  logic cout0, cout1, unused_tap0, unused_tap1;
  logic [MagW-1:0] unused_sum0, unused_sum1;

  assign left_mag0  = issue ? left0_q[MagW-1:0] : '0;
  assign left_mag1  = issue ? left1_q[MagW-1:0] : '0;
  assign right_mag0 = issue ? ~right0[MagW-1:0] : '0;
  assign right_mag1 = right1[MagW-1:0];

  dpk_conv_adder #(
      .Width  (MagW),
      .KeepSum(1'b0)
  ) u_sub (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .x0_i   (left_mag0),
      .x1_i   (left_mag1),
      .y0_i   (right_mag0),
      .y1_i   (right_mag1),
      .cin0_i (issue),
      .cin1_i (1'b0),
      .rand_i (rand_i[CmpAddRandW-1:0]),
      .sum0_o (unused_sum0),
      .sum1_o (unused_sum1),
      .tap0_o (unused_tap0),
      .tap1_o (unused_tap1),
      .cout0_o(cout0),
      .cout1_o(cout1)
  );

  // records wait for the borrow, in delay lines where pairs come closer than the comparison takes
  // and in one held pair at the upper levels
  localparam int unsigned Spacing = 2 ** (Level + 1);
  localparam bit HoldPair = (Spacing >= MagW + 3);

  logic [LiveW-1:0] diff0_line, diff1_line, left0_line, left1_line;
  logic valid_line;

  dpk_conv_delay #(
      .Width(1),
      .Depth(MagW + 3)
  ) u_valid (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(issue),
      .data_o(valid_line)
  );

  if (HoldPair) begin : g_hold
    logic [LiveW-1:0] diff0_q, diff1_q, held0_q, held1_q;
    logic diff_due;

    dpk_conv_delay #(
        .Width(1),
        .Depth(MagW + 1)
    ) u_due (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .data_i(issue),
        .data_o(diff_due)
    );

    // the pair is zeroed once the winner has been taken
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        diff0_q <= '0;
        diff1_q <= '0;
        held0_q <= '0;
        held1_q <= '0;
      end else if (clear_i || (en_i && (issue || valid_line))) begin
        diff0_q <= (clear_i || !issue) ? '0 : left0_q ^ right0;
        diff1_q <= (clear_i || !issue) ? '0 : left1_q ^ right1;
        held0_q <= (clear_i || !issue) ? '0 : left0_q;
        held1_q <= (clear_i || !issue) ? '0 : left1_q;
      end
    end

    assign diff0_line = diff_due ? diff0_q : '0;
    assign diff1_line = diff_due ? diff1_q : '0;
    assign left0_line = valid_line ? held0_q : '0;
    assign left1_line = valid_line ? held1_q : '0;
  end else begin : g_lines
    dpk_conv_delay #(
        .Width(LiveW),
        .Depth(MagW + 1)
    ) u_diff0 (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .data_i(issue ? left0_q ^ right0 : '0),
        .data_o(diff0_line)
    );

    dpk_conv_delay #(
        .Width(LiveW),
        .Depth(MagW + 1)
    ) u_diff1 (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .data_i(issue ? left1_q ^ right1 : '0),
        .data_o(diff1_line)
    );

    dpk_conv_delay #(
        .Width(LiveW),
        .Depth(MagW + 3)
    ) u_left0 (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .data_i(issue ? left0_q : '0),
        .data_o(left0_line)
    );

    dpk_conv_delay #(
        .Width(LiveW),
        .Depth(MagW + 3)
    ) u_left1 (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .data_i(issue ? left1_q : '0),
        .data_o(left1_line)
    );
  end

  // take the right entry when it is strictly larger
  logic take0, take1;
  logic [LiveW-1:0] pick0, pick1;

  assign take0 = !cout0;
  assign take1 = cout1;

  dpk_hpc2_and #(
      .Width(LiveW)
  ) u_pick (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .a0_i  ({LiveW{take0}}),
      .a1_i  ({LiveW{take1}}),
      .b0_i  (diff0_line),
      .b1_i  (diff1_line),
      .rand_i(rand_i[RandW-1:CmpAddRandW]),
      .q0_o  (pick0),
      .q1_o  (pick1)
  );

  logic take0_q, take1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take0_q <= 1'b0;
      take1_q <= 1'b0;
    end else if (flop_en) begin
      take0_q <= !clear_i && take0;
      take1_q <= !clear_i && take1;
    end
  end

  // winner with its new index bit
  logic [RecW-1:0] out0_q, out1_q;
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out0_q <= '0;
      out1_q <= '0;
      out_valid_q <= 1'b0;
    end else if (flop_en) begin
      out0_q <= '0;
      out1_q <= '0;
      out_valid_q <= !clear_i && valid_line;
      if (!clear_i && valid_line) begin
        out0_q[LiveW-1:0] <= left0_line ^ pick0;
        out1_q[LiveW-1:0] <= left1_line ^ pick1;
        out0_q[LiveW] <= take0_q;
        out1_q[LiveW] <= take1_q;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_rec0_o  = out0_q;
  assign out_rec1_o  = out1_q;

  logic unused_inputs;

  assign unused_inputs = ^{in_rec0_i[RecW-1:LiveW], in_rec1_i[RecW-1:LiveW], unused_sum0,
                           unused_sum1, unused_tap0, unused_tap1};

endmodule
