module dpk_mul
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               seq_mul_en_i,
    input  logic                               seq_mul_clear_i,
    input  logic                               seq_mul_start_i,
    input  dpk_mul_cmd_t                       seq_mul_cmd_i,
    input  dpk_param_t                         seq_all_param_i,
    output logic                               mul_seq_done_o,
    output dpk_coef_req_t                      mul_coef0_req_o,
    output dpk_coef_req_t                      mul_coef1_req_o,
    input  logic             [      CoefW-1:0] coef0_mul_rdata_i,
    input  logic             [      CoefW-1:0] coef1_mul_rdata_i,
    output dpk_dense_req_t                     mul_dense_req_o        [MaxLanes],
    input  logic             [      WordW-1:0] dense_mul_rdata_i      [MaxLanes],
    output dpk_acc_rd_req_t                    mul_acc0_rd_o,
    output dpk_acc_wr_req_t                    mul_acc0_wr_o,
    input  logic             [      WordW-1:0] acc0_mul_rdata_i,
    output dpk_acc_rd_req_t                    mul_acc1_rd_o,
    output dpk_acc_wr_req_t                    mul_acc1_wr_o,
    input  logic             [      WordW-1:0] acc1_mul_rdata_i,
    output dpk_submodn_req_t                   mul_conv_submodn_o,
    output logic             [RandMulAuxW-1:0] mul_conv_submodn_rand_o,
    output logic                               mul_conv_stall_o,
    input  dpk_submodn_rsp_t                   conv_mul_submodn_i,
    input  logic             [   RandMulW-1:0] prng_mul_rand_i,
    input  logic                               prng_mul_valid_i,
    output logic                               mul_prng_draw_o,
    output logic                               mul_prng_want_o,
    output logic                               mul_prng_boundary_o,

    // lane clock gates
    input logic [MaxLanes-1:0] seq_mul_lane_gate_i
);

  dpk_mul_cmd_t ctrl_prep_cmd;
  logic [LaneW:0] ctrl_prep_lanes;
  logic [MaxLanes-1:0] ctrl_lane;
  logic [NW-1:0] ctrl_n;
  logic [WordCountW-1:0] ctrl_m;
  logic [BitW-1:0] ctrl_gap;
  logic [NW-1:0] ctrl_cand_mask;
  logic ctrl_go;
  logic ctrl_advance;
  logic ctrl_mask_shift;
  logic [StepW-1:0] ctrl_step;
  logic ctrl_load;
  logic ctrl_setup;
  logic ctrl_first;
  logic [1:0][PosW-1:0] ctrl_seg_start;
  logic [1:0][PosW-1:0] ctrl_wr_start;
  dpk_mul_rd_ctl_t ctrl_rd;
  dpk_mul_wr_ctl_t ctrl_wr;
  logic ctrl_sweep_end;
  logic ctrl_prep_restart;
  logic ctrl_prep_start;

  logic prep_ctrl_ready;
  logic prep_ctrl_aux_busy;
  dpk_mul_entry_t [MaxLanes-1:0] prep_branch_entry;
  logic [NW-1:0] prep_wr_rot;

  logic [RandMulMaskW-1:0] prng_mask_word;
  logic [RandMulAuxW-1:0] prng_aux_word;
  logic [MaxLanes-1:0][WordW-1:0] mask_branch_word;
  logic [WordW-1:0] mask_wr_word;
  logic [MaxLanes-1:0][WordW-1:0] branch_wr_word;
  logic [WordW-1:0] branch_wr_sum;

  // only n, the lane count and the hiding flag are taken from the job parameters
  logic unused_param;
  assign unused_param = ^seq_all_param_i;

  // the step count and the sweep end are seen only by the checkers
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_step, ctrl_sweep_end};

  assign prng_mask_word = prng_mul_rand_i[RandMaskLsb+:RandMulMaskW];
  assign prng_aux_word = prng_mul_rand_i[RandAuxLsb+:RandMulAuxW];

  dpk_mul_ctrl u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .seq_mul_en_i        (seq_mul_en_i),
      .seq_mul_clear_i     (seq_mul_clear_i),
      .seq_mul_start_i     (seq_mul_start_i),
      .seq_mul_cmd_i       (seq_mul_cmd_i),
      .ctrl_n_i            (seq_all_param_i.n),
      .ctrl_lanes_log2_i   (seq_all_param_i.lanes_log2),
      .ctrl_hiding_i       (seq_all_param_i.hiding),
      .prng_mul_valid_i    (prng_mul_valid_i),
      .prng_aux_word_i     (prng_aux_word),
      .prep_ctrl_ready_i   (prep_ctrl_ready),
      .prep_ctrl_aux_busy_i(prep_ctrl_aux_busy),
      .ctrl_prep_cmd_o     (ctrl_prep_cmd),
      .ctrl_prep_lanes_o   (ctrl_prep_lanes),
      .ctrl_lane_o         (ctrl_lane),
      .ctrl_n_o            (ctrl_n),
      .ctrl_m_o            (ctrl_m),
      .ctrl_gap_o          (ctrl_gap),
      .ctrl_cand_mask_o    (ctrl_cand_mask),
      .ctrl_go_o           (ctrl_go),
      .ctrl_advance_o      (ctrl_advance),
      .ctrl_mask_shift_o   (ctrl_mask_shift),
      .ctrl_step_o         (ctrl_step),
      .ctrl_load_o         (ctrl_load),
      .ctrl_setup_o        (ctrl_setup),
      .ctrl_first_o        (ctrl_first),
      .ctrl_seg_start_o    (ctrl_seg_start),
      .ctrl_wr_start_o     (ctrl_wr_start),
      .ctrl_rd_o           (ctrl_rd),
      .ctrl_wr_o           (ctrl_wr),
      .ctrl_sweep_end_o    (ctrl_sweep_end),
      .ctrl_prep_restart_o (ctrl_prep_restart),
      .ctrl_prep_start_o   (ctrl_prep_start),
      .mul_seq_done_o      (mul_seq_done_o),
      .mul_prng_draw_o     (mul_prng_draw_o),
      .mul_prng_want_o     (mul_prng_want_o),
      .mul_prng_boundary_o (mul_prng_boundary_o),
      .mul_conv_stall_o    (mul_conv_stall_o)
  );

  dpk_mul_prep u_prep (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .seq_mul_en_i           (seq_mul_en_i),
      .seq_mul_clear_i        (seq_mul_clear_i),
      .ctrl_prep_restart_i    (ctrl_prep_restart),
      .ctrl_prep_start_i      (ctrl_prep_start),
      .ctrl_prep_take_i       (ctrl_load),
      .ctrl_prep_go_i         (ctrl_go),
      .ctrl_prep_cmd_i        (ctrl_prep_cmd),
      .ctrl_prep_lanes_i      (ctrl_prep_lanes),
      .ctrl_prep_n_i          (ctrl_n),
      .ctrl_prep_cand_mask_i  (ctrl_cand_mask),
      .prng_aux_word_i        (prng_aux_word),
      .prep_ctrl_ready_o      (prep_ctrl_ready),
      .prep_ctrl_aux_busy_o   (prep_ctrl_aux_busy),
      .prep_branch_entry_o    (prep_branch_entry),
      .prep_wr_rot_o          (prep_wr_rot),
      .mul_coef0_req_o        (mul_coef0_req_o),
      .mul_coef1_req_o        (mul_coef1_req_o),
      .coef0_mul_rdata_i      (coef0_mul_rdata_i),
      .coef1_mul_rdata_i      (coef1_mul_rdata_i),
      .mul_conv_submodn_o     (mul_conv_submodn_o),
      .mul_conv_submodn_rand_o(mul_conv_submodn_rand_o),
      .conv_mul_submodn_i     (conv_mul_submodn_i)
  );

  dpk_mul_mask u_mask (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seq_mul_en_i       (seq_mul_en_i),
      .seq_mul_clear_i    (seq_mul_clear_i),
      .ctrl_mask_lane_i   (ctrl_lane),
      .ctrl_mask_shift_i  (ctrl_mask_shift),
      .ctrl_mask_advance_i(ctrl_advance),
      .prng_mask_word_i   (prng_mask_word),
      .mask_branch_word_o (mask_branch_word),
      .mask_wr_word_o     (mask_wr_word)
  );

  // read branches, one per lane
  for (genvar r = 0; r < MaxLanes; r++) begin : g_lane
    logic lane_clk;

    dpk_clk_gate u_gate (
        .clk_i(clk_i),
        .en_i (seq_mul_lane_gate_i[r]),
        .clk_o(lane_clk)
    );

    dpk_mul_branch u_branch (
        .clk_i              (lane_clk),
        .rst_ni             (rst_ni),
        .seq_mul_en_i       (seq_mul_en_i),
        .seq_mul_clear_i    (seq_mul_clear_i),
        .ctrl_branch_lane_i (ctrl_lane[r]),
        .ctrl_branch_load_i (ctrl_load),
        .ctrl_branch_setup_i(ctrl_setup),
        .ctrl_branch_rd_i   (ctrl_rd),
        .ctrl_branch_start_i(ctrl_seg_start),
        .ctrl_branch_n_i    (ctrl_n),
        .ctrl_branch_m_i    (ctrl_m),
        .ctrl_branch_gap_i  (ctrl_gap),
        .prep_branch_entry_i(prep_branch_entry[r]),
        .mask_branch_word_i (mask_branch_word[r]),
        .mul_dense_req_o    (mul_dense_req_o[r]),
        .dense_mul_rdata_i  (dense_mul_rdata_i[r]),
        .branch_wr_word_o   (branch_wr_word[r])
    );
  end

  // share 0 takes the words of the active branches, share 1 their combined masks. An idle
  // branch keeps its last word from a job with more lanes, so it is left out here.
  always_comb begin
    branch_wr_sum = '0;
    for (int r = 0; r < MaxLanes; r++) begin
      if (ctrl_lane[r]) branch_wr_sum = branch_wr_sum ^ branch_wr_word[r];
    end
  end

  dpk_mul_wr u_wr0 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .seq_mul_en_i    (seq_mul_en_i),
      .seq_mul_clear_i (seq_mul_clear_i),
      .ctrl_wr_load_i  (ctrl_load),
      .ctrl_wr_setup_i (ctrl_setup),
      .ctrl_wr_i       (ctrl_wr),
      .ctrl_wr_start_i (ctrl_wr_start),
      .ctrl_wr_first_i (ctrl_first),
      .ctrl_wr_m_i     (ctrl_m),
      .ctrl_wr_gap_i   (ctrl_gap),
      .prep_wr_rot_i   (prep_wr_rot),
      .branch_wr_word_i(branch_wr_sum),
      .mul_acc_rd_o    (mul_acc0_rd_o),
      .mul_acc_wr_o    (mul_acc0_wr_o),
      .acc_mul_rdata_i (acc0_mul_rdata_i)
  );

  dpk_mul_wr u_wr1 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .seq_mul_en_i    (seq_mul_en_i),
      .seq_mul_clear_i (seq_mul_clear_i),
      .ctrl_wr_load_i  (ctrl_load),
      .ctrl_wr_setup_i (ctrl_setup),
      .ctrl_wr_i       (ctrl_wr),
      .ctrl_wr_start_i (ctrl_wr_start),
      .ctrl_wr_first_i (ctrl_first),
      .ctrl_wr_m_i     (ctrl_m),
      .ctrl_wr_gap_i   (ctrl_gap),
      .prep_wr_rot_i   (prep_wr_rot),
      .branch_wr_word_i(mask_wr_word),
      .mul_acc_rd_o    (mul_acc1_rd_o),
      .mul_acc_wr_o    (mul_acc1_wr_o),
      .acc_mul_rdata_i (acc1_mul_rdata_i)
  );

endmodule
