module dpk_rm_fht
  import dpk_rm_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          en_i,
    input  logic                          clear_i,
    input  logic                          sum_add_i,
    input  logic                          sum_first_i,
    input  logic [ Lanes-1:0][ArithW-1:0] sum_lanes_i,
    input  logic                          fht_load_i,
    input  logic                          fht_layer_i,
    input  logic [       2:0]             fht_level_i,
    input  logic                          fht_drain_i,
    input  logic [ArithW-1:0]             fht_offset_i,
    output logic                          fht_valid_o,
    output logic [ArithW-1:0]             fht_value_o
);

  localparam int unsigned Values = CodeBits;

  // sums of the copies, rotated by one lane group per add so that the group being added is
  // always at the head
  logic [ArithW-1:0] sum_q[Values];
  logic sum_en;

  assign sum_en = clear_i || (en_i && sum_add_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < Values; j++) sum_q[j] <= '0;
    end else if (sum_en) begin
      for (int j = 0; j < Values - Lanes; j++) sum_q[j] <= clear_i ? '0 : sum_q[j+Lanes];
      for (int k = 0; k < Lanes; k++) begin
        sum_q[Values-Lanes+k] <= clear_i ? '0 : (sum_first_i ? '0 : sum_q[k]) + sum_lanes_i[k];
      end
    end
  end

  // transform values, loaded, transformed in place and drained from the head
  logic [ArithW-1:0] fht_q[Values];
  logic [ArithW-1:0] fht_d[Values];
  logic fht_en;

  assign fht_en = clear_i || (en_i && (fht_load_i || fht_layer_i || fht_drain_i));

  always_comb begin
    for (int j = 0; j < Values; j++) fht_d[j] = fht_q[j];
    if (fht_load_i) begin
      for (int j = 0; j < Values; j++) fht_d[j] = sum_q[j];
    end else if (fht_layer_i) begin
      for (int j = 0; j < Values; j++) begin
        for (int l = 0; l < Layers; l++) begin
          if (fht_level_i == 3'(l)) begin
            if (j[l]) fht_d[j] = fht_q[j-(1<<l)] - fht_q[j];
            else fht_d[j] = fht_q[j] + fht_q[j+(1<<l)];
          end
        end
      end
    end else if (fht_drain_i) begin
      for (int j = 0; j < Values - 1; j++) fht_d[j] = fht_q[j+1];
      fht_d[Values-1] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < Values; j++) fht_q[j] <= '0;
    end else if (fht_en) begin
      for (int j = 0; j < Values; j++) fht_q[j] <= clear_i ? '0 : fht_d[j];
    end
  end

  // head value out, with the offset of T[0] taken off
  logic [ArithW-1:0] out_q;
  logic out_valid_q;
  logic out_en;

  assign out_en = clear_i || en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      out_valid_q <= 1'b0;
    end else if (out_en) begin
      out_q <= (clear_i || !fht_drain_i) ? '0 : fht_q[0] - fht_offset_i;
      out_valid_q <= !clear_i && fht_drain_i;
    end
  end

  assign fht_valid_o = out_valid_q;
  assign fht_value_o = out_q;

endmodule
