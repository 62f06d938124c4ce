module dpk_keccak_share
  import dpk_keccak_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   en_i,
    input  dpk_keccak_share_op_e                   op_i,
    input  logic                 [      RateW-1:0] rate_xor_i,
    input  logic                                   writeback_valid_i,
    input  logic                 [     GroupW-1:0] writeback_group_i,
    input  dpk_keccak_chi_t                        chi_i,
    input  logic                 [KeccakLaneW-1:0] iota_i,
    output dpk_keccak_state_t                      state_o
);

  dpk_keccak_state_t state_q, state_d, merged;

  // chi write-back of one group, with iota on lane 0
  always_comb begin
    merged = state_q;
    if (writeback_valid_i) begin
      for (int group = 0; group < ChiGroups; group++) begin
        if (writeback_group_i == GroupW'(group)) begin
          for (int slice = 0; slice < ChiSlices; slice++) begin
            for (int lane = 0; lane < Lanes; lane++) begin
              merged[lane*KeccakLaneW+group*ChiSlices+slice] ^= chi_i[slice*Lanes+lane];
            end
            merged[group*ChiSlices+slice] ^= iota_i[group*ChiSlices+slice];
          end
        end
      end
    end
  end

  always_comb begin
    unique case (op_i)
      ShareClear:  state_d = '0;
      ShareXor:    state_d = state_q ^ {{(StateW - RateW) {1'b0}}, rate_xor_i};
      ShareLinear: state_d = theta_rho_pi(merged);
      ShareChi:    state_d = merged;
      default:     state_d = state_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (en_i && op_i != ShareHold) begin
      state_q <= state_d;
    end
  end

  assign state_o = state_q;

endmodule
