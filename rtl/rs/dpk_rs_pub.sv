module dpk_rs_pub
  import dpk_pkg::*;
  import dpk_gf_pkg::*;
  import dpk_rs_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic          [               7:0] seq_rs_poly_i,
    input  logic          [GenPolyBytes*8-1:0] seq_rs_gen_poly_i,
    input  dpk_rs_state_e                      ctrl_state_i,
    input  logic          [      CoefIdxW-1:0] ctrl_coef_i,
    input  logic          [         StepW-1:0] ctrl_step_i,
    input  logic          [         StepW-1:0] ctrl_step_copy_i [StepCopies],
    input  logic                               ctrl_clear_i,
    input  logic                               ctrl_start_i,
    input  logic                               ctrl_adv_i,
    input  logic          [        CoefIdxW:0] ctrl_delta_i,
    input  logic          [        CoefIdxW:0] ctrl_delta2_i,
    input  gf_t                                store_pub_sym0_i,
    input  gf_t                                store_pub_sym1_i,
    input  gf_t                                store_pub_lam0_i,
    input  gf_t                                store_pub_lam1_i,
    input  gf_t                                store_pub_omg0_i,
    input  gf_t                                store_pub_omg1_i,
    input  gf_t                                store_pub_fb0_i,
    input  gf_t                                store_pub_fb1_i,
    input  gf_t                                store_pub_syn0_i [    SynMax],
    input  gf_t                                store_pub_syn1_i [    SynMax],
    output gf_red_t                            pub_red_o,
    output gf_t                                pub_acc0_o       [  PubLanes],
    output gf_t                                pub_acc1_o       [  PubLanes],
    output gf_t                                pub_y0_o         [  PubLanes],
    output gf_t                                pub_y1_o         [  PubLanes],
    output logic          [        CoefIdxW:0] pub_lfsr_idx_o   [  PubLanes]
);

  dpk_rs_state_e state_q;
  logic [StepW-1:0] step_q;
  logic clear, start, adv;
  logic [CoefIdxW:0] t, t2;

  assign state_q = ctrl_state_i;
  assign step_q = ctrl_step_i;
  assign clear = ctrl_clear_i;
  assign start = ctrl_start_i;
  assign adv = ctrl_adv_i;
  assign t = ctrl_delta_i;
  assign t2 = ctrl_delta2_i;

  // public field constants
  gf_t poly;
  gf_red_t red_q;
  gf_t gen_q, gen2_q;
  gf_t cst_q[PubLanes];
  gf_t beta_q[ChienLanes];
  gf_t beta2_q[ChienLanes];
  logic chien_first;

  assign poly = seq_rs_poly_i;
  assign chien_first = (state_q == StOmega) && (step_q == StepW'(MulLatency));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) red_q <= '0;
    else if (clear || start) red_q <= clear ? '0 : gf_red_table(poly);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q  <= '0;
      gen2_q <= '0;
    end else if (clear || start || (adv && ((state_q == StSynSet) || (state_q == StChSet)
                                            || chien_first))) begin
      if (clear) begin
        gen_q  <= '0;
        gen2_q <= '0;
      end else if (start) begin
        gen_q  <= 8'h02;
        gen2_q <= '0;
      end else if (chien_first) begin
        gen_q  <= 8'h01;
        gen2_q <= 8'h01;
      end else if (state_q == StSynSet) begin
        gen_q <= gf_xtime(gen_q, poly);
      end else begin
        gen_q  <= gf_xtime_inv(gen_q, poly);
        gen2_q <= gf_xtime_inv(gf_xtime_inv(gen2_q, poly), poly);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < PubLanes; m++) cst_q[m] <= '0;
    end else if (clear || (adv && (state_q == StSynSet))) begin
      for (int m = 0; m < PubLanes - 1; m++) cst_q[m] <= clear ? '0 : cst_q[m+1];
      cst_q[PubLanes-1] <= clear ? '0 : gen_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < ChienLanes; l++) begin
        beta_q[l]  <= '0;
        beta2_q[l] <= '0;
      end
    end else if (clear || (adv && (state_q == StChSet))) begin
      for (int l = 0; l < ChienLanes - 1; l++) begin
        beta_q[l]  <= clear ? '0 : beta_q[l+1];
        beta2_q[l] <= clear ? '0 : beta2_q[l+1];
      end
      beta_q[ChienLanes-1]  <= clear ? '0 : gen_q;
      beta2_q[ChienLanes-1] <= clear ? '0 : gen2_q;
    end
  end

  // public multiplier bank, sharewise
  gf_t acc0_q[PubLanes];
  gf_t acc1_q[PubLanes];
  gf_t pub_a0[PubLanes];
  gf_t pub_a1[PubLanes];
  gf_t pub_c[PubLanes];
  gf_t pub_x0[PubLanes];
  gf_t pub_x1[PubLanes];
  gf_t pub_y0[PubLanes];
  gf_t pub_y1[PubLanes];
  logic [CoefIdxW:0] lfsr_j[PubLanes];
  logic [CoefIdxW:0] chien_j;
  logic [StepW-1:0] lane_step[PubLanes];

  assign chien_j = {1'b0, ctrl_coef_i};

  // each lane group reads its own step copy
  if (PubLanes % StepCopies != 0) begin : gen_copy_fit
    $error("step copies must split the public lanes evenly");
  end

  always_comb begin
    for (int m = 0; m < PubLanes; m++) lane_step[m] = ctrl_step_copy_i[m/(PubLanes/StepCopies)];
  end

  always_comb begin
    for (int m = 0; m < PubLanes; m++) begin
      lfsr_j[m] = t2 - 7'd1 - 7'(PubLanes * int'(lane_step[m])) - 7'(m);
      pub_a0[m] = acc0_q[m];
      pub_a1[m] = acc1_q[m];
      pub_c[m]  = cst_q[m];
      pub_x0[m] = store_pub_sym0_i;
      pub_x1[m] = store_pub_sym1_i;
      if ((state_q == StChRun) || (state_q == StForney)) begin
        pub_c[m] = ((m % ChienPolys) == 1) ? beta2_q[m/ChienPolys] : beta_q[m/ChienPolys];
        if ((m % ChienPolys) == 2) begin
          pub_x0[m] = (chien_j < t) ? store_pub_omg0_i : '0;
          pub_x1[m] = (chien_j < t) ? store_pub_omg1_i : '0;
        end else begin
          pub_x0[m] = store_pub_lam0_i;
          pub_x1[m] = store_pub_lam1_i;
        end
      end else if (state_q == StLfsrRun) begin
        pub_a0[m] = store_pub_fb0_i;
        pub_a1[m] = store_pub_fb1_i;
        pub_c[m] = seq_rs_gen_poly_i[8*lfsr_j[m][CoefIdxW-1:0]+:8];
        pub_x0[m] = (lfsr_j[m] == '0 || lfsr_j[m][CoefIdxW]) ? '0 :
            store_pub_syn0_i[lfsr_j[m][CoefIdxW-1:0]-1'b1];
        pub_x1[m] = (lfsr_j[m] == '0 || lfsr_j[m][CoefIdxW]) ? '0 :
            store_pub_syn1_i[lfsr_j[m][CoefIdxW-1:0]-1'b1];
      end
      pub_y0[m] = gf_mul(pub_a0[m], pub_c[m], red_q) ^ pub_x0[m];
      pub_y1[m] = gf_mul(pub_a1[m], pub_c[m], red_q) ^ pub_x1[m];
    end
  end

  // horner accumulators
  logic acc_zero, acc_step;

  assign acc_zero = adv && ((state_q == StSynSet) || (state_q == StChSet));
  assign acc_step = adv && ((state_q == StSynRun) || (state_q == StChRun));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < PubLanes; m++) begin
        acc0_q[m] <= '0;
        acc1_q[m] <= '0;
      end
    end else if (clear || start || acc_zero || acc_step) begin
      for (int m = 0; m < PubLanes; m++) begin
        if (clear || start || acc_zero) begin
          acc0_q[m] <= '0;
          acc1_q[m] <= '0;
        end else if (!((state_q == StChRun) && (m % ChienPolys == 1) && !chien_j[0])) begin
          acc0_q[m] <= pub_y0[m];
          acc1_q[m] <= pub_y1[m];
        end
      end
    end
  end

  assign pub_red_o = red_q;
  assign pub_acc0_o = acc0_q;
  assign pub_acc1_o = acc1_q;
  assign pub_y0_o = pub_y0;
  assign pub_y1_o = pub_y1;
  assign pub_lfsr_idx_o = lfsr_j;

endmodule
