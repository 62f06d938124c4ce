module dpk_rs
  import dpk_pkg::*;
  import dpk_gf_pkg::*;
  import dpk_rs_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        seq_rs_en_i,
    input  logic                        seq_rs_clear_i,
    input  logic                        seq_rs_start_i,
    input  dpk_rs_cmd_t                 seq_rs_cmd_i,
    input  dpk_param_t                  seq_all_param_i,
    output logic                        rs_seq_done_o,
    input  dpk_sym_t                    rm_rs_sym0_i,
    input  dpk_sym_t                    rm_rs_sym1_i,
    output logic                        rs_rm_ready_o,
    output dpk_sym_t                    rs_rm_sym0_o,
    output dpk_sym_t                    rs_rm_sym1_o,
    input  logic                        rm_rs_ready_i,
    input  dpk_strm_t                   scratch_rs_strm0_i,
    input  dpk_strm_t                   scratch_rs_strm1_i,
    output logic                        rs_scratch_ready_o,
    output dpk_strm_t                   rs_scratch_strm0_o,
    output dpk_strm_t                   rs_scratch_strm1_o,
    input  logic                        scratch_rs_ready_i,
    input  logic        [RandSampW-1:0] prng_rs_rand_i,
    input  logic                        prng_rs_valid_i,
    output logic                        rs_prng_draw_o
);

  // the gadget slices of one draw never overlap and must fit the sampling field
  if (RandUsedW > RandSampW) begin : gen_rand_fit
    $error("randomness slices exceed the sampling field");
  end

  // control
  dpk_rs_state_e state_q;
  logic [SymIdxW-1:0] idx_q;
  logic [CoefIdxW:0] grp_q, upd_hi, t, t2;
  logic [StepW-1:0] step_q;
  logic [StepW-1:0] step_copy_q[StepCopies];
  logic [CoefIdxW-1:0] upd_steps_m1;
  logic [3:0] out_words_m1;
  logic [7:0] n1, k;
  logic run, clear, start, adv, draw, sym_take, word_take, dsc_issue, upd_issue, upd_last;

  assign n1 = seq_all_param_i.n1;
  assign k = seq_all_param_i.k;
  assign run = seq_rs_en_i && !seq_rs_clear_i;
  assign rs_prng_draw_o = draw;

  dpk_rs_ctrl u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .seq_rs_en_i         (seq_rs_en_i),
      .seq_rs_clear_i      (seq_rs_clear_i),
      .seq_rs_start_i      (seq_rs_start_i),
      .seq_rs_cmd_i        (seq_rs_cmd_i),
      .seq_rs_n1_i         (seq_all_param_i.n1),
      .seq_rs_k_i          (seq_all_param_i.k),
      .seq_rs_delta_i      (seq_all_param_i.delta),
      .rm_rs_valid_i       (rm_rs_sym0_i.valid),
      .scratch_rs_valid_i  (scratch_rs_strm0_i.valid),
      .rm_rs_ready_i       (rm_rs_ready_i),
      .scratch_rs_ready_i  (scratch_rs_ready_i),
      .prng_rs_valid_i     (prng_rs_valid_i),
      .ctrl_rm_ready_o     (rs_rm_ready_o),
      .ctrl_scratch_ready_o(rs_scratch_ready_o),
      .ctrl_done_o         (rs_seq_done_o),
      .ctrl_draw_o         (draw),
      .ctrl_state_o        (state_q),
      .ctrl_idx_o          (idx_q),
      .ctrl_group_o        (grp_q),
      .ctrl_step_o         (step_q),
      .ctrl_step_copy_o    (step_copy_q),
      .ctrl_clear_o        (clear),
      .ctrl_start_o        (start),
      .ctrl_adv_o          (adv),
      .ctrl_sym_take_o     (sym_take),
      .ctrl_word_take_o    (word_take),
      .ctrl_dsc_issue_o    (dsc_issue),
      .ctrl_upd_issue_o    (upd_issue),
      .ctrl_upd_last_o     (upd_last),
      .ctrl_upd_high_o     (upd_hi),
      .ctrl_delta_o        (t),
      .ctrl_delta2_o       (t2),
      .ctrl_upd_steps_m1_o (upd_steps_m1),
      .ctrl_out_words_m1_o (out_words_m1)
  );

  // secret storage, one array per share domain
  gf_t sym0_q[N1Max];
  gf_t sym1_q[N1Max];
  gf_t syn0_q[SynMax];
  gf_t syn1_q[SynMax];
  gf_t lam0_q[LamLen];
  gf_t lam1_q[LamLen];
  gf_t bb0_q[LamLen];
  gf_t bb1_q[LamLen];
  gf_t omg0_q[DeltaMax];
  gf_t omg1_q[DeltaMax];
  gf_t gam0_q, gam1_q, dsc0_q, dsc1_q, kc0_q, kc1_q, fb0_q, fb1_q;

  // coefficient read, zero past the last coefficient
  function automatic gf_t pick(input gf_t coefs[LamLen], input logic [CoefIdxW-1:0] idx);
    gf_t value;
    value = '0;
    for (int j = 0; j < LamLen; j++) if (idx == CoefIdxW'(j)) value = coefs[j];
    return value;
  endfunction

  // public multiplier bank
  gf_red_t red_q;
  gf_t acc0_q[PubLanes];
  gf_t acc1_q[PubLanes];
  gf_t pub_y0[PubLanes];
  gf_t pub_y1[PubLanes];
  logic [CoefIdxW:0] lfsr_j[PubLanes];
  logic [CoefIdxW-1:0] chien_j;

  assign chien_j = idx_q[CoefIdxW-1:0];

  dpk_rs_pub u_pub (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seq_rs_poly_i    (seq_all_param_i.field_poly),
      .seq_rs_gen_poly_i(seq_all_param_i.gen_poly),
      .ctrl_state_i     (state_q),
      .ctrl_coef_i      (chien_j),
      .ctrl_step_i      (step_q),
      .ctrl_step_copy_i (step_copy_q),
      .ctrl_clear_i     (clear),
      .ctrl_start_i     (start),
      .ctrl_adv_i       (adv),
      .ctrl_delta_i     (t),
      .ctrl_delta2_i    (t2),
      .store_pub_sym0_i (sym0_q[idx_q]),
      .store_pub_sym1_i (sym1_q[idx_q]),
      .store_pub_lam0_i (pick(lam0_q, chien_j)),
      .store_pub_lam1_i (pick(lam1_q, chien_j)),
      .store_pub_omg0_i (omg0_q[chien_j[CoefIdxW-2:0]]),
      .store_pub_omg1_i (omg1_q[chien_j[CoefIdxW-2:0]]),
      .store_pub_fb0_i  (fb0_q),
      .store_pub_fb1_i  (fb1_q),
      .store_pub_syn0_i (syn0_q),
      .store_pub_syn1_i (syn1_q),
      .pub_red_o        (red_q),
      .pub_acc0_o       (acc0_q),
      .pub_acc1_o       (acc1_q),
      .pub_y0_o         (pub_y0),
      .pub_y1_o         (pub_y1),
      .pub_lfsr_idx_o   (lfsr_j)
  );

  // masked lanes
  gf_t lane_a0  [MulLanes];
  gf_t lane_a1  [MulLanes];
  gf_t lane_b0  [MulLanes];
  gf_t lane_b1  [MulLanes];
  gf_t lane_q0  [MulLanes];
  gf_t lane_q1  [MulLanes];
  gf_t forney_a0[MulLanes];
  gf_t forney_a1[MulLanes];
  gf_t forney_b0[MulLanes];
  gf_t forney_b1[MulLanes];
  dpk_rs_tag_t tag_d, tag_s1_q, tag_s2_q;
  logic [CoefIdxW:0] lane_j[MulLanes];
  logic [CoefIdxW:0] lane_s[MulLanes];
  logic lane_on[MulLanes];

  always_comb begin
    tag_d = '{kind: TagNone, idx: '0};
    if (dsc_issue) tag_d = '{kind: TagDsc, idx: '0};
    if (upd_issue) tag_d = '{kind: TagUpd, idx: upd_hi[CoefIdxW-1:0]};
    if ((state_q == StOmega) && (step_q == '0))
      tag_d = '{kind: TagOmega, idx: grp_q[CoefIdxW-1:0]};
    for (int l = 0; l < MulLanes; l++) begin
      lane_a0[l] = '0;
      lane_a1[l] = '0;
      lane_b0[l] = '0;
      lane_b1[l] = '0;
      lane_j[l]  = '0;
      lane_s[l]  = '0;
      lane_on[l] = 1'b0;
      // convolution terms lam_j s_(target - j)
      if (tag_d.kind == TagDsc || tag_d.kind == TagOmega) begin
        lane_j[l]  = 7'(MulLanes) * ((tag_d.kind == TagDsc) ? 7'(step_q) : 7'(idx_q)) + 7'(l);
        lane_s[l]  = grp_q - lane_j[l];
        lane_on[l] = (lane_j[l] <= ((tag_d.kind == TagDsc) ? t : grp_q)) && !lane_s[l][CoefIdxW];
        if (lane_on[l]) begin
          lane_a0[l] = pick(lam0_q, lane_j[l][CoefIdxW-1:0]);
          lane_a1[l] = pick(lam1_q, lane_j[l][CoefIdxW-1:0]);
          lane_b0[l] = syn0_q[lane_s[l][CoefIdxW-1:0]];
          lane_b1[l] = syn1_q[lane_s[l][CoefIdxW-1:0]];
        end
      end
      // gamma lam_j and dsc b_(j-1), two coefficients a step
      if (tag_d.kind == TagUpd) begin
        lane_j[l]  = upd_hi - 7'(l / 2);
        lane_on[l] = !lane_j[l][CoefIdxW];
        if (lane_on[l] && (l % 2 == 0)) begin
          lane_a0[l] = gam0_q;
          lane_a1[l] = gam1_q;
          lane_b0[l] = pick(lam0_q, lane_j[l][CoefIdxW-1:0]);
          lane_b1[l] = pick(lam1_q, lane_j[l][CoefIdxW-1:0]);
        end
        if (lane_on[l] && (l % 2 == 1) && (lane_j[l] != '0)) begin
          lane_a0[l] = dsc0_q;
          lane_a1[l] = dsc1_q;
          lane_b0[l] = pick(bb0_q, lane_j[l][CoefIdxW-1:0] - 1'b1);
          lane_b1[l] = pick(bb1_q, lane_j[l][CoefIdxW-1:0] - 1'b1);
        end
      end
      if (state_q == StForney) begin
        lane_a0[l] = forney_a0[l];
        lane_a1[l] = forney_a1[l];
        lane_b0[l] = forney_b0[l];
        lane_b1[l] = forney_b1[l];
      end
    end
  end

  for (genvar l = 0; l < MulLanes; l++) begin : gen_lane
    dpk_rs_forney u_forney (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .ctrl_draw_i       (draw),
        .ctrl_clear_i      (clear),
        .ctrl_active_i     (state_q == StForney),
        .ctrl_step_i       (step_q),
        .pub_forney_red_i  (red_q),
        .pub_forney_der0_i (acc0_q[ChienPolys*l+1]),
        .pub_forney_der1_i (acc1_q[ChienPolys*l+1]),
        .pub_forney_eval0_i(acc0_q[ChienPolys*l+2]),
        .pub_forney_eval1_i(acc1_q[ChienPolys*l+2]),
        .mul_forney_q0_i   (lane_q0[l]),
        .mul_forney_q1_i   (lane_q1[l]),
        .forney_mul_a0_o   (forney_a0[l]),
        .forney_mul_a1_o   (forney_a1[l]),
        .forney_mul_b0_o   (forney_b0[l]),
        .forney_mul_b1_o   (forney_b1[l])
    );

    dpk_gf_mul u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (draw),
        .clear_i(clear),
        .red_i  (red_q),
        .a0_i   (lane_a0[l]),
        .a1_i   (lane_a1[l]),
        .b0_i   (lane_b0[l]),
        .b1_i   (lane_b1[l]),
        .rand_i (prng_rs_rand_i[RandMulsLsb+l*MulRandW+:MulRandW]),
        .q0_o   (lane_q0[l]),
        .q1_o   (lane_q1[l])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_s1_q <= '{kind: TagNone, idx: '0};
      tag_s2_q <= '{kind: TagNone, idx: '0};
    end else if (clear || draw) begin
      tag_s1_q <= clear ? '{kind: TagNone, idx: '0} : tag_d;
      tag_s2_q <= clear ? '{kind: TagNone, idx: '0} : tag_s1_q;
    end
  end

  // zero tests: the discrepancy in the iterations, the locator values in the search
  gf_t zero_x0[ChienLanes];
  gf_t zero_x1[ChienLanes];
  logic [ChienLanes-1:0] zero0, zero1;
  logic [ZeroRandW-1:0] zero_rand[ChienLanes];
  logic in_forney, in_bm;

  assign in_forney = (state_q == StForney);
  assign in_bm = (state_q == StBmDsc) || (state_q == StBmZero) || (state_q == StBmUpd);

  always_comb begin
    for (int l = 0; l < ChienLanes; l++) begin
      zero_x0[l]   = in_forney ? acc0_q[ChienPolys*l] : '0;
      zero_x1[l]   = in_forney ? acc1_q[ChienPolys*l] : '0;
      zero_rand[l] = in_forney ? prng_rs_rand_i[RandAuxLsb+(l-1)*ZeroRandW+:ZeroRandW] : '0;
    end
    zero_x0[0]   = in_forney ? acc0_q[0] : dsc0_q;
    zero_x1[0]   = in_forney ? acc1_q[0] : dsc1_q;
    zero_rand[0] = prng_rs_rand_i[RandZeroLsb+:ZeroRandW];
  end

  for (genvar l = 0; l < ChienLanes; l++) begin : gen_zero
    dpk_rs_zero u_zero (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (draw),
        .clear_i(clear),
        .x0_i   (zero_x0[l]),
        .x1_i   (zero_x1[l]),
        .rand_i (zero_rand[l]),
        .zero0_o(zero0[l]),
        .zero1_o(zero1[l])
    );
  end

  // k + 1 and the update condition, dsc nonzero and k >= 0
  gf_t inc0, inc1;
  logic cond0, cond1;
  logic [IncRandW+CondRandW-1:0] bm_rand;

  // k and the condition enter their gadgets only while the iterations own the randomness slice
  gf_t bm_k0, bm_k1;

  assign bm_rand = in_bm ? prng_rs_rand_i[RandAuxLsb+:IncRandW+CondRandW] : '0;
  assign bm_k0   = in_bm ? kc0_q : '0;
  assign bm_k1   = in_bm ? kc1_q : '0;

  dpk_rs_inc u_inc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (draw),
      .clear_i(clear),
      .k0_i   (bm_k0),
      .k1_i   (bm_k1),
      .rand_i (bm_rand[IncRandW-1:0]),
      .inc0_o (inc0),
      .inc1_o (inc1)
  );

  dpk_hpc3_and #(
      .Width(1)
  ) u_cond (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (draw),
      .clear_i(clear),
      .a0_i   (in_bm && !zero0[0]),
      .a1_i   (in_bm && zero1[0]),
      .b0_i   (in_bm && !kc0_q[GfW-1]),
      .b1_i   (in_bm && kc1_q[GfW-1]),
      .rand_i (bm_rand[IncRandW+:CondRandW]),
      .q0_o   (cond0),
      .q1_o   (cond1)
  );

  // selects: b, gamma and k in the update, the error value in the search
  gf_t sel_a0 [MulLanes];
  gf_t sel_a1 [MulLanes];
  gf_t sel_b0 [MulLanes];
  gf_t sel_b1 [MulLanes];
  gf_t sel_q0 [MulLanes];
  gf_t sel_q1 [MulLanes];
  gf_t keep0_q[MulLanes];
  gf_t keep1_q[MulLanes];
  gf_t keep0_d[MulLanes];
  gf_t keep1_d[MulLanes];

  always_comb begin
    for (int l = 0; l < MulLanes; l++) begin
      sel_a0[l]  = '0;
      sel_a1[l]  = '0;
      sel_b0[l]  = '0;
      sel_b1[l]  = '0;
      keep0_d[l] = '0;
      keep1_d[l] = '0;
    end
    if (upd_issue) begin
      // b_j becomes lam_j when cond holds, else b_(j-1)
      for (int l = 0; l < 2; l++) begin
        sel_a0[l] = {GfW{cond0}};
        sel_a1[l] = {GfW{cond1}};
        if (!lane_j[2*l][CoefIdxW]) begin
          keep0_d[l] = (lane_j[2*l] == '0) ? '0 : pick(bb0_q, lane_j[2*l][CoefIdxW-1:0] - 1'b1);
          keep1_d[l] = (lane_j[2*l] == '0) ? '0 : pick(bb1_q, lane_j[2*l][CoefIdxW-1:0] - 1'b1);
          sel_b0[l]  = pick(lam0_q, lane_j[2*l][CoefIdxW-1:0]) ^ keep0_d[l];
          sel_b1[l]  = pick(lam1_q, lane_j[2*l][CoefIdxW-1:0]) ^ keep1_d[l];
        end
      end
      // gamma becomes dsc, k becomes -k - 1, when cond holds
      if (upd_last) begin
        sel_a0[2]  = {GfW{cond0}};
        sel_a1[2]  = {GfW{cond1}};
        keep0_d[2] = gam0_q;
        keep1_d[2] = gam1_q;
        sel_b0[2]  = dsc0_q ^ gam0_q;
        sel_b1[2]  = dsc1_q ^ gam1_q;
        sel_a0[3]  = {GfW{cond0}};
        sel_a1[3]  = {GfW{cond1}};
        keep0_d[3] = inc0;
        keep1_d[3] = inc1;
        sel_b0[3]  = ~kc0_q ^ inc0;
        sel_b1[3]  = kc1_q ^ inc1;
      end
    end
    if (in_forney && (step_q == 5'd14)) begin
      for (int l = 0; l < MulLanes; l++) begin
        sel_a0[l] = {GfW{zero0[l]}};
        sel_a1[l] = {GfW{zero1[l]}};
        sel_b0[l] = lane_q0[l];
        sel_b1[l] = lane_q1[l];
      end
    end
  end

  for (genvar l = 0; l < MulLanes; l++) begin : gen_sel
    dpk_hpc3_and #(
        .Width(GfW)
    ) u_sel (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (draw),
        .clear_i(clear),
        .a0_i   (sel_a0[l]),
        .a1_i   (sel_a1[l]),
        .b0_i   (sel_b0[l]),
        .b1_i   (sel_b1[l]),
        .rand_i (prng_rs_rand_i[RandSelLsb+l*SelRandW+:SelRandW]),
        .q0_o   (sel_q0[l]),
        .q1_o   (sel_q1[l])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < MulLanes; l++) begin
        keep0_q[l] <= '0;
        keep1_q[l] <= '0;
      end
    end else if (clear || draw) begin
      for (int l = 0; l < MulLanes; l++) begin
        keep0_q[l] <= clear ? '0 : keep0_d[l];
        keep1_q[l] <= clear ? '0 : keep1_d[l];
      end
    end
  end

  // lane sums
  gf_t sum_lo0, sum_lo1, sum_hi0, sum_hi1, sum_all0, sum_all1;

  assign sum_hi0  = lane_q0[0] ^ lane_q0[1];
  assign sum_hi1  = lane_q1[0] ^ lane_q1[1];
  assign sum_lo0  = lane_q0[2] ^ lane_q0[3];
  assign sum_lo1  = lane_q1[2] ^ lane_q1[3];
  assign sum_all0 = sum_hi0 ^ sum_lo0;
  assign sum_all1 = sum_hi1 ^ sum_lo1;

  // iteration state
  logic upd_s1, upd_s2, last_s1;
  logic [CoefIdxW-1:0] hi_s1, hi_s2;

  assign upd_s1 = draw && (tag_s1_q.kind == TagUpd);
  assign upd_s2 = draw && (tag_s2_q.kind == TagUpd);
  assign hi_s1  = tag_s1_q.idx;
  assign hi_s2  = tag_s2_q.idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_s1 <= 1'b0;
    else if (clear || draw) last_s1 <= !clear && upd_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < LamLen; j++) begin
        lam0_q[j] <= '0;
        lam1_q[j] <= '0;
        bb0_q[j]  <= '0;
        bb1_q[j]  <= '0;
      end
    end else if (clear || start || upd_s1 || upd_s2) begin
      for (int j = 0; j < LamLen; j++) begin
        if (clear || start) begin
          lam0_q[j] <= (!clear && j == 0) ? 8'h01 : '0;
          lam1_q[j] <= '0;
          bb0_q[j]  <= (!clear && j == 0) ? 8'h01 : '0;
          bb1_q[j]  <= '0;
        end else begin
          if (upd_s2 && j == int'(hi_s2)) begin
            lam0_q[j] <= sum_hi0;
            lam1_q[j] <= sum_hi1;
          end
          if (upd_s2 && j + 1 == int'(hi_s2)) begin
            lam0_q[j] <= sum_lo0;
            lam1_q[j] <= sum_lo1;
          end
          if (upd_s1 && j == int'(hi_s1)) begin
            bb0_q[j] <= sel_q0[0] ^ keep0_q[0];
            bb1_q[j] <= sel_q1[0] ^ keep1_q[0];
          end
          if (upd_s1 && j + 1 == int'(hi_s1)) begin
            bb0_q[j] <= sel_q0[1] ^ keep0_q[1];
            bb1_q[j] <= sel_q1[1] ^ keep1_q[1];
          end
        end
      end
    end
  end

  logic dsc_clear, dsc_acc;

  assign dsc_clear = (state_q == StBmUpd) && (step_q == StepW'(upd_steps_m1) + StepW'(MulLatency));
  assign dsc_acc   = draw && (tag_s2_q.kind == TagDsc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gam0_q <= '0;
      gam1_q <= '0;
      kc0_q  <= '0;
      kc1_q  <= '0;
      dsc0_q <= '0;
      dsc1_q <= '0;
    end else if (clear || start || (draw && (last_s1 || dsc_clear || dsc_acc))) begin
      if (clear || start || last_s1) begin
        gam0_q <= (clear || start) ? ((clear) ? '0 : 8'h01) : sel_q0[2] ^ keep0_q[2];
        gam1_q <= (clear || start) ? '0 : sel_q1[2] ^ keep1_q[2];
        kc0_q  <= (clear || start) ? '0 : sel_q0[3] ^ keep0_q[3];
        kc1_q  <= (clear || start) ? '0 : sel_q1[3] ^ keep1_q[3];
      end
      if (clear || start || dsc_clear || dsc_acc) begin
        dsc0_q <= (clear || start || dsc_clear) ? '0 : dsc0_q ^ sum_all0;
        dsc1_q <= (clear || start || dsc_clear) ? '0 : dsc1_q ^ sum_all1;
      end
    end
  end

  // evaluator coefficients
  logic omega_acc;

  assign omega_acc = draw && (tag_s2_q.kind == TagOmega);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < DeltaMax; i++) begin
        omg0_q[i] <= '0;
        omg1_q[i] <= '0;
      end
    end else if (clear || start || omega_acc) begin
      for (int i = 0; i < DeltaMax; i++) begin
        if (clear || start) begin
          omg0_q[i] <= '0;
          omg1_q[i] <= '0;
        end else if (i == int'(tag_s2_q.idx)) begin
          omg0_q[i] <= omg0_q[i] ^ sum_all0;
          omg1_q[i] <= omg1_q[i] ^ sum_all1;
        end
      end
    end
  end

  // syndromes, and the parity of the encoder in the same registers
  logic syn_write, lfsr_write;

  assign syn_write  = adv && (state_q == StSynRun) && (idx_q == '0);
  assign lfsr_write = adv && (state_q == StLfsrRun);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < SynMax; j++) begin
        syn0_q[j] <= '0;
        syn1_q[j] <= '0;
      end
    end else if (clear || start || syn_write || lfsr_write) begin
      for (int j = 0; j < SynMax; j++) begin
        if (clear || start) begin
          syn0_q[j] <= '0;
          syn1_q[j] <= '0;
        end else if (syn_write) begin
          for (int m = 0; m < PubLanes; m++) begin
            if (j == PubLanes * int'(grp_q) + m) begin
              syn0_q[j] <= pub_y0[m];
              syn1_q[j] <= pub_y1[m];
            end
          end
        end else begin
          for (int m = 0; m < PubLanes; m++) begin
            if (!lfsr_j[m][CoefIdxW] && j == int'(lfsr_j[m])) begin
              syn0_q[j] <= pub_y0[m];
              syn1_q[j] <= pub_y1[m];
            end
          end
        end
      end
    end
  end

  // encoder feedback
  logic [SymIdxW-1:0] msg_idx;

  assign msg_idx = SymIdxW'(t2) + idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb0_q <= '0;
      fb1_q <= '0;
    end else if (clear || (adv && (state_q == StLfsrFeed))) begin
      fb0_q <= clear ? '0 : sym0_q[msg_idx] ^ syn0_q[t2[CoefIdxW-1:0]-1'b1];
      fb1_q <= clear ? '0 : sym1_q[msg_idx] ^ syn1_q[t2[CoefIdxW-1:0]-1'b1];
    end
  end

  // received symbols, corrected in place; message bytes of the encoder
  logic fix;
  logic [SymIdxW-1:0] fix_pos[ChienLanes];
  logic [SymIdxW-1:0] word_pos;

  assign fix = adv && in_forney && (step_q == 5'd15);
  assign word_pos = SymIdxW'(t2) + {idx_q[3:0], 3'b000};

  always_comb begin
    for (int l = 0; l < ChienLanes; l++) fix_pos[l] = SymIdxW'(ChienLanes * int'(grp_q) + l);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < N1Max; i++) begin
        sym0_q[i] <= '0;
        sym1_q[i] <= '0;
      end
    end else if (clear || start || sym_take || word_take || fix) begin
      for (int i = 0; i < N1Max; i++) begin
        if (clear || start) begin
          sym0_q[i] <= '0;
          sym1_q[i] <= '0;
        end else if (sym_take) begin
          if (i == int'(idx_q)) begin
            sym0_q[i] <= rm_rs_sym0_i.data;
            sym1_q[i] <= rm_rs_sym1_i.data;
          end
        end else if (word_take) begin
          for (int b = 0; b < StrbW; b++) begin
            if (i == int'(word_pos) + b && (8 * int'(idx_q) + b) < int'(k)) begin
              sym0_q[i] <= scratch_rs_strm0_i.data[8*b+:8];
              sym1_q[i] <= scratch_rs_strm1_i.data[8*b+:8];
            end
          end
        end else begin
          for (int l = 0; l < ChienLanes; l++) begin
            if (i == int'(fix_pos[l]) && int'(fix_pos[l]) < int'(n1)) begin
              sym0_q[i] <= sym0_q[i] ^ sel_q0[l];
              sym1_q[i] <= sym1_q[i] ^ sel_q1[l];
            end
          end
        end
      end
    end
  end

  // m' toward the scratch
  logic [3:0] last_bytes;

  assign last_bytes = 4'(k - {idx_q[4:0], 3'b000});

  always_comb begin
    rs_scratch_strm0_o = '0;
    rs_scratch_strm1_o = '0;
    if (run && state_q == StOut) begin
      rs_scratch_strm0_o.valid = 1'b1;
      rs_scratch_strm1_o.valid = 1'b1;
      rs_scratch_strm0_o.last  = (idx_q == SymIdxW'(out_words_m1));
      rs_scratch_strm1_o.last  = rs_scratch_strm0_o.last;
      for (int b = 0; b < StrbW; b++) begin
        if (rs_scratch_strm0_o.last ? (b < int'(last_bytes)) : 1'b1) begin
          rs_scratch_strm0_o.strb[b] = 1'b1;
          rs_scratch_strm1_o.strb[b] = 1'b1;
          rs_scratch_strm0_o.data[8*b+:8] = sym0_q[word_pos+SymIdxW'(b)];
          rs_scratch_strm1_o.data[8*b+:8] = sym1_q[word_pos+SymIdxW'(b)];
        end
      end
    end
  end

  // codeword toward the reed-muller encoder
  always_comb begin
    rs_rm_sym0_o = '0;
    rs_rm_sym1_o = '0;
    if (run && state_q == StEncOut) begin
      rs_rm_sym0_o.valid = 1'b1;
      rs_rm_sym1_o.valid = 1'b1;
      rs_rm_sym0_o.last  = (8'(idx_q) == n1 - 8'd1);
      rs_rm_sym1_o.last  = rs_rm_sym0_o.last;
      if (idx_q < SymIdxW'(t2)) begin
        rs_rm_sym0_o.data = syn0_q[idx_q[CoefIdxW-1:0]];
        rs_rm_sym1_o.data = syn1_q[idx_q[CoefIdxW-1:0]];
      end else begin
        rs_rm_sym0_o.data = sym0_q[idx_q];
        rs_rm_sym1_o.data = sym1_q[idx_q];
      end
    end
  end

  // fields of other units, the count bits above the largest values, and the share-1 copies of
  // handshake bits that move in lockstep with share 0
  logic unused_inputs;

  assign unused_inputs = ^{seq_all_param_i, rm_rs_sym0_i.last, rm_rs_sym1_i.valid,
                           rm_rs_sym1_i.last, scratch_rs_strm0_i.last, scratch_rs_strm0_i.strb,
                           scratch_rs_strm1_i.valid, scratch_rs_strm1_i.last,
                           scratch_rs_strm1_i.strb,
                           upd_steps_m1[CoefIdxW-1], prng_rs_rand_i[RandSampW-1:RandUsedW]};

endmodule
