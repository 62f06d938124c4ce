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
    input  logic [   BankSize-1:0] seen0_i,
    input  logic [   BankSize-1:0] seen1_i,
    input  logic [   BankSize-1:0] hit0_i       [BankSize],
    input  logic [   BankSize-1:0] hit1_i       [BankSize],
    input  logic [      CoefW-1:0] cand0_i      [BankSize],
    input  logic [      CoefW-1:0] cand1_i      [BankSize],
    input  logic [      CoefW-1:0] index_i      [BankSize],
    input  logic [ ChainRandW-1:0] chain_rand_i,
    input  logic [SelectRandW-1:0] select_rand_i,
    output logic [      CoefW-1:0] final0_o     [BankSize],
    output logic [      CoefW-1:0] final1_o     [BankSize]
);

  // collision flags, seeded by the running or of the pass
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
        .b0_i  (hit0_i[k][lead]),
        .b1_i  (hit1_i[k][lead]),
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

    // only members below the source take the update
    assign merged0[k] = below_mask[k] ? ~keep0 : collide0_q[k];
    assign merged1[k] = below_mask[k] ? keep1 : collide1_q[k];

    // final value, the candidate or its own index under the masked flag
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
