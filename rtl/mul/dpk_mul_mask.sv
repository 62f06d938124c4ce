module dpk_mul_mask
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               seq_mul_en_i,
    input  logic                               seq_mul_clear_i,
    input  logic [    MaxLanes-1:0]            ctrl_mask_lane_i,
    input  logic                               ctrl_mask_shift_i,
    input  logic                               ctrl_mask_advance_i,
    input  logic [RandMulMaskW-1:0]            prng_mask_word_i,
    output logic [    MaxLanes-1:0][WordW-1:0] mask_branch_word_o,
    output logic [       WordW-1:0]            mask_wr_word_o
);

  logic [MaskWords-1:0][WordW-1:0] shift_q;
  logic [MaskWords-1:0] shift_en;
  logic [WordW-1:0] sigma_d;
  logic [WordW-1:0] sigma_q;
  logic [WordW-1:0] sigma_out_q;
  logic sigma_en;

  // shift register, only the words the active lanes tap are clocked
  for (genvar k = 0; k < MaskWords; k++) begin : g_shift
    assign shift_en[k] = seq_mul_en_i
                       && (seq_mul_clear_i || (ctrl_mask_shift_i && ctrl_mask_lane_i[(k+1)/2]));

    if (k == 0) begin : g_head
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shift_q[k] <= '0;
        end else if (shift_en[k]) begin
          shift_q[k] <= seq_mul_clear_i ? '0 : prng_mask_word_i;
        end
      end
    end else begin : g_body
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shift_q[k] <= '0;
        end else if (shift_en[k]) begin
          shift_q[k] <= seq_mul_clear_i ? '0 : shift_q[k-1];
        end
      end
    end
  end

  // taps at every second word
  always_comb begin
    sigma_d = '0;
    for (int r = 0; r < MaxLanes; r++) begin
      mask_branch_word_o[r] = ctrl_mask_lane_i[r] ? shift_q[2*r] : '0;
      sigma_d = sigma_d ^ mask_branch_word_o[r];
    end
  end

  // combined word, aligned with the insertion and then the branch output registers
  assign sigma_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_mask_advance_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sigma_q <= '0;
      sigma_out_q <= '0;
    end else if (sigma_en) begin
      sigma_q <= seq_mul_clear_i ? '0 : sigma_d;
      sigma_out_q <= seq_mul_clear_i ? '0 : sigma_q;
    end
  end

  assign mask_wr_word_o = sigma_out_q;

endmodule
