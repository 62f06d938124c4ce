module dpk_samp_match #(
    parameter  int unsigned Width = 16,
    localparam int unsigned RandW = Width
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             clear_i,
    input  logic             restart_i,
    input  logic             word_valid_i,
    input  logic             accumulate_i,
    input  logic [Width-1:0] cand0_i,
    input  logic [Width-1:0] cand1_i,
    input  logic [Width-1:0] word0_i,
    input  logic [Width-1:0] word1_i,
    input  logic [RandW-1:0] rand_i,
    output logic             seen0_o,
    output logic             seen1_o,
    output logic             equal0_o,
    output logic             equal1_o
);

  // bitwise equality, forced to a sharing of zero for an empty slot
  logic [Width-1:0] same0, same1;

  assign same0 = word_valid_i ? ~(cand0_i ^ word0_i) : '0;
  assign same1 = word_valid_i ? (cand1_i ^ word1_i) : '0;

  // and tree, each level registering its a side as hpc2 expects
  localparam int unsigned Levels = $clog2(Width);

  logic [Width-1:0] level0[Levels+1];
  logic [Width-1:0] level1[Levels+1];

  assign level0[0] = same0;
  assign level1[0] = same1;

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned Half = Width >> (l + 1);
    localparam int unsigned RandLsb = Width - (Width >> l);
    logic [Half-1:0] a0_q, a1_q, q0, q1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a0_q <= '0;
        a1_q <= '0;
      end else if (en_i || clear_i) begin
        a0_q <= clear_i ? '0 : level0[l][Half-1:0];
        a1_q <= clear_i ? '0 : level1[l][Half-1:0];
      end
    end

    dpk_hpc2_and #(
        .Width(Half)
    ) u_and (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .a0_i  (a0_q),
        .a1_i  (a1_q),
        .b0_i  (level0[l][2*Half-1:Half]),
        .b1_i  (level1[l][2*Half-1:Half]),
        .rand_i(rand_i[RandLsb+:Half]),
        .q0_o  (q0),
        .q1_o  (q1)
    );

    assign level0[l+1] = Width'(q0);
    assign level1[l+1] = Width'(q1);
  end

  // a word outside the running or reaches it as a sharing of no match
  logic accumulate_out, miss0, miss1;

  dpk_conv_delay #(
      .Width(1),
      .Depth(2 * Levels)
  ) u_accumulate (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i(accumulate_i),
      .data_o(accumulate_out)
  );

  assign miss0 = accumulate_out ? ~level0[Levels][0] : 1'b1;
  assign miss1 = accumulate_out ? level1[Levels][0] : 1'b0;
  assign equal0_o = level0[Levels][0];
  assign equal1_o = level1[Levels][0];

  // running or of every match, as not(not seen and not match)
  logic seen0, seen1, keep0, keep1;
  logic restart_q, restart;

  // The restart is held for one more enabled cycle because the gadget takes b one cycle ahead of
  // a. A restart of one cycle would otherwise be anded with a stale b, which after a clear is a
  // sharing of a match.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) restart_q <= 1'b0;
    else if (en_i || clear_i) restart_q <= !clear_i && restart_i;
  end

  assign restart = restart_i || restart_q;
  assign keep0   = restart ? 1'b1 : seen0;
  assign keep1   = restart ? 1'b0 : seen1;

  dpk_hpc2_and #(
      .Width(1)
  ) u_acc (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .a0_i  (keep0),
      .a1_i  (keep1),
      .b0_i  (miss0),
      .b1_i  (miss1),
      .rand_i(rand_i[RandW-1]),
      .q0_o  (seen0),
      .q1_o  (seen1)
  );

  assign seen0_o = ~seen0;
  assign seen1_o = seen1;

endmodule
