module dpk_samp_resolve
  import dpk_pkg::*;
  import dpk_samp_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   en_i,
    input  logic                   clear_i,
    input  logic                   load_i,
    input  logic                   update_i,
    input  logic [   BankIdxW-1:0] source_i,
    input  logic                   next_i,
    input  logic                   hit_tag_i,
    input  logic [   BankIdxW-1:0] hit_source_i,
    input  logic [   BankSize-1:0] seen0_i,
    input  logic [   BankSize-1:0] seen1_i,
    input  logic [   BankSize-1:0] equal0_i,
    input  logic [   BankSize-1:0] equal1_i,
    input  logic [      CoefW-1:0] cand0_i      [BankSize],
    input  logic [      CoefW-1:0] cand1_i      [BankSize],
    input  logic [      CoefW-1:0] index_i      [BankSize],
    input  logic [ ChainRandW-1:0] chain_rand_i,
    input  logic [SelectRandW-1:0] select_rand_i,
    output logic [      CoefW-1:0] final0_o     [BankSize],
    output logic [      CoefW-1:0] final1_o     [BankSize]
);

  // index hit flags
  logic hit_tag;
  logic [BankIdxW-1:0] hit_source;
  logic [BankSize-1:0] hit0_q[BankSize];
  logic [BankSize-1:0] hit1_q[BankSize];

  dpk_conv_delay #(
      .Width(BankIdxW + 1),
      .Depth(TreeLatency)
  ) u_hit_tag (
      .clk_i,
      .rst_ni,
      .en_i,
      .clear_i,
      .data_i({hit_tag_i, hit_source_i}),
      .data_o({hit_tag, hit_source})
  );

  for (genvar k = 0; k < BankSize; k++) begin : g_hit
    for (genvar j = 0; j < BankSize; j++) begin : g_source
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hit0_q[k][j] <= 1'b0;
          hit1_q[k][j] <= 1'b0;
        end else if (clear_i || (en_i && hit_tag && hit_source == BankIdxW'(j) && j < k)) begin
          hit0_q[k][j] <= !clear_i && equal0_i[k];
          hit1_q[k][j] <= !clear_i && equal1_i[k];
        end
      end
    end
  end

  // collision flags
  logic [BankSize-1:0] collide0_q, collide1_q;
  logic [BankSize-1:0] merged0, merged1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collide0_q <= '0;
      collide1_q <= '0;
    end else if (clear_i) begin
      collide0_q <= '0;
      collide1_q <= '0;
    end else if (load_i) begin
      collide0_q <= seen0_i;
      collide1_q <= seen1_i;
    end else if (en_i && update_i) begin
      collide0_q <= merged0;
      collide1_q <= merged1;
    end
  end

  // a member above that was replaced by its own index collides with a candidate equal to it
  logic source0, source1;
  logic [BankSize-1:0] below_mask;

  assign below_mask = {BankSize{1'b1}} << ((BankIdxW + 1)'(source_i) + (BankIdxW + 1)'(1));

  // the hit flags lead the source flag by one cycle, so a step takes four cycles
  logic [BankIdxW-1:0] lead;

  assign lead = next_i ? source_i + BankIdxW'(1) : source_i;
  assign source0 = collide0_q[source_i];
  assign source1 = collide1_q[source_i];

  for (genvar k = 0; k < BankSize; k++) begin : g_slot
    logic via0, via1, keep0, keep1;

    dpk_hpc2_and #(
        .Width(1)
    ) u_via (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .a0_i  (source0),
        .a1_i  (source1),
        .b0_i  (hit0_q[k][lead]),
        .b1_i  (hit1_q[k][lead]),
        .rand_i(chain_rand_i[2*k]),
        .q0_o  (via0),
        .q1_o  (via1)
    );

    dpk_hpc2_and #(
        .Width(1)
    ) u_keep (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .a0_i  (~collide0_q[k]),
        .a1_i  (collide1_q[k]),
        .b0_i  (~via0),
        .b1_i  (via1),
        .rand_i(chain_rand_i[2*k+1]),
        .q0_o  (keep0),
        .q1_o  (keep1)
    );

    // update below the source
    assign merged0[k] = below_mask[k] ? ~keep0 : collide0_q[k];
    assign merged1[k] = below_mask[k] ? keep1 : collide1_q[k];

    // masked final select
    logic [CoefW-1:0] flip0, flip1;

    dpk_hpc2_and #(
        .Width(CoefW)
    ) u_select (
        .clk_i,
        .rst_ni,
        .en_i,
        .clear_i,
        .a0_i  ({CoefW{collide0_q[k]}}),
        .a1_i  ({CoefW{collide1_q[k]}}),
        .b0_i  (cand0_i[k] ^ index_i[k]),
        .b1_i  (cand1_i[k]),
        .rand_i(select_rand_i[k*CoefW+:CoefW]),
        .q0_o  (flip0),
        .q1_o  (flip1)
    );

    assign final0_o[k] = cand0_i[k] ^ flip0;
    assign final1_o[k] = cand1_i[k] ^ flip1;
  end

endmodule
