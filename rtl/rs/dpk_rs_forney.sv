module dpk_rs_forney
  import dpk_gf_pkg::*;
  import dpk_rs_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                ctrl_draw_i,
    input  logic                ctrl_clear_i,
    input  logic                ctrl_active_i,
    input  logic    [StepW-1:0] ctrl_step_i,
    input  gf_red_t             pub_forney_red_i,
    input  gf_t                 pub_forney_der0_i,
    input  gf_t                 pub_forney_der1_i,
    input  gf_t                 pub_forney_eval0_i,
    input  gf_t                 pub_forney_eval1_i,
    input  gf_t                 mul_forney_q0_i,
    input  gf_t                 mul_forney_q1_i,
    output gf_t                 forney_mul_a0_o,
    output gf_t                 forney_mul_a1_o,
    output gf_t                 forney_mul_b0_o,
    output gf_t                 forney_mul_b1_o
);

  // x^254 as x^3, x^15, x^252 and x^254, one square a step and one product every two steps
  gf_t sq0, sq1;
  gf_t x2_0_q, x2_1_q, x3_0_q, x3_1_q, x12_0_q, x12_1_q, pw0_q, pw1_q;
  logic keep_x2, keep_x3, keep_x12, keep_pw;

  always_comb begin
    sq0 = '0;
    sq1 = '0;
    forney_mul_a0_o = '0;
    forney_mul_a1_o = '0;
    forney_mul_b0_o = '0;
    forney_mul_b1_o = '0;
    if (ctrl_active_i) begin
      unique case (ctrl_step_i)
        5'd0: begin
          sq0 = gf_mul(pub_forney_der0_i, pub_forney_der0_i, pub_forney_red_i);
          sq1 = gf_mul(pub_forney_der1_i, pub_forney_der1_i, pub_forney_red_i);
          forney_mul_a0_o = pub_forney_der0_i;
          forney_mul_a1_o = pub_forney_der1_i;
          forney_mul_b0_o = sq0;
          forney_mul_b1_o = sq1;
        end
        5'd2, 5'd5: begin
          sq0 = gf_mul(mul_forney_q0_i, mul_forney_q0_i, pub_forney_red_i);
          sq1 = gf_mul(mul_forney_q1_i, mul_forney_q1_i, pub_forney_red_i);
        end
        5'd3: begin
          sq0 = gf_mul(pw0_q, pw0_q, pub_forney_red_i);
          sq1 = gf_mul(pw1_q, pw1_q, pub_forney_red_i);
          forney_mul_a0_o = x3_0_q;
          forney_mul_a1_o = x3_1_q;
          forney_mul_b0_o = sq0;
          forney_mul_b1_o = sq1;
        end
        5'd6, 5'd7: begin
          sq0 = gf_mul(pw0_q, pw0_q, pub_forney_red_i);
          sq1 = gf_mul(pw1_q, pw1_q, pub_forney_red_i);
        end
        5'd8: begin
          sq0 = gf_mul(pw0_q, pw0_q, pub_forney_red_i);
          sq1 = gf_mul(pw1_q, pw1_q, pub_forney_red_i);
          forney_mul_a0_o = sq0;
          forney_mul_a1_o = sq1;
          forney_mul_b0_o = x12_0_q;
          forney_mul_b1_o = x12_1_q;
        end
        5'd10: begin
          forney_mul_a0_o = mul_forney_q0_i;
          forney_mul_a1_o = mul_forney_q1_i;
          forney_mul_b0_o = x2_0_q;
          forney_mul_b1_o = x2_1_q;
        end
        5'd12: begin
          forney_mul_a0_o = mul_forney_q0_i;
          forney_mul_a1_o = mul_forney_q1_i;
          forney_mul_b0_o = pub_forney_eval0_i;
          forney_mul_b1_o = pub_forney_eval1_i;
        end
        default: ;
      endcase
    end
  end

  assign keep_x2 = ctrl_active_i && (ctrl_step_i == 5'd0);
  assign keep_x3 = ctrl_active_i && (ctrl_step_i == 5'd2);
  assign keep_x12 = ctrl_active_i && (ctrl_step_i == 5'd3);
  assign keep_pw = ctrl_active_i && ((ctrl_step_i == 5'd2) || (ctrl_step_i == 5'd5)
      || (ctrl_step_i == 5'd6) || (ctrl_step_i == 5'd7));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x2_0_q <= '0;
      x2_1_q <= '0;
    end else if (ctrl_clear_i || (ctrl_draw_i && keep_x2)) begin
      x2_0_q <= ctrl_clear_i ? '0 : sq0;
      x2_1_q <= ctrl_clear_i ? '0 : sq1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x3_0_q <= '0;
      x3_1_q <= '0;
    end else if (ctrl_clear_i || (ctrl_draw_i && keep_x3)) begin
      x3_0_q <= ctrl_clear_i ? '0 : mul_forney_q0_i;
      x3_1_q <= ctrl_clear_i ? '0 : mul_forney_q1_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x12_0_q <= '0;
      x12_1_q <= '0;
    end else if (ctrl_clear_i || (ctrl_draw_i && keep_x12)) begin
      x12_0_q <= ctrl_clear_i ? '0 : sq0;
      x12_1_q <= ctrl_clear_i ? '0 : sq1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pw0_q <= '0;
      pw1_q <= '0;
    end else if (ctrl_clear_i || (ctrl_draw_i && keep_pw)) begin
      pw0_q <= ctrl_clear_i ? '0 : sq0;
      pw1_q <= ctrl_clear_i ? '0 : sq1;
    end
  end

endmodule
