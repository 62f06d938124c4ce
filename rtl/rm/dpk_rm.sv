module dpk_rm
  import dpk_pkg::*;
  import dpk_rm_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            seq_rm_en_i,
    input  logic                            seq_rm_clear_i,
    input  logic                            seq_rm_start_i,
    input  dpk_rm_cmd_t                     seq_rm_cmd_i,
    input  dpk_param_t                      seq_all_param_i,
    output logic                            rm_seq_done_o,
    output dpk_acc_rd_req_t                 rm_acc0_rd_o,
    output dpk_acc_rd_req_t                 rm_acc1_rd_o,
    input  logic            [    WordW-1:0] acc0_rm_rdata_i,
    input  logic            [    WordW-1:0] acc1_rm_rdata_i,
    output dpk_acc_wr_req_t                 rm_acc0_wr_o,
    output dpk_acc_wr_req_t                 rm_acc1_wr_o,
    output dpk_sym_t                        rm_rs_sym0_o,
    output dpk_sym_t                        rm_rs_sym1_o,
    input  logic                            rs_rm_ready_i,
    input  dpk_sym_t                        rs_rm_sym0_i,
    input  dpk_sym_t                        rs_rm_sym1_i,
    output logic                            rm_rs_ready_o,
    input  logic            [RandSampW-1:0] prng_rm_rand_i,
    input  logic                            prng_rm_valid_i,
    output logic                            rm_prng_draw_o
);

  // command and parameters
  logic unit_clear, start, dec_start, enc_start;
  dpk_rm_mode_e mode_q;
  logic [7:0] n1_q, dup_q;

  assign unit_clear = seq_rm_en_i && seq_rm_clear_i;
  assign start = seq_rm_en_i && !seq_rm_clear_i && seq_rm_start_i;
  assign dec_start = start && (seq_rm_cmd_i.mode == RmDecode);
  assign enc_start = start && (seq_rm_cmd_i.mode == RmEncode);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= RmDecode;
      n1_q   <= '0;
      dup_q  <= '0;
    end else if (unit_clear || start) begin
      mode_q <= unit_clear ? RmDecode : seq_rm_cmd_i.mode;
      n1_q   <= unit_clear ? '0 : seq_all_param_i.n1;
      dup_q  <= unit_clear ? '0 : seq_all_param_i.rm_dup;
    end
  end

  // the decoder advances as a whole and holds while the symbol consumer stalls. It draws in the
  // advancing cycles in which a gadget works on data, and holds while such a cycle finds no
  // randomness.
  logic dec_busy_q, sym_valid_q, sym_take, adv, rand_need;

  assign sym_take = seq_rm_en_i && sym_valid_q && rs_rm_ready_i;
  assign adv = seq_rm_en_i && !seq_rm_clear_i && dec_busy_q && (prng_rm_valid_i || !rand_need)
      && !(sym_valid_q && !rs_rm_ready_i);
  assign rm_prng_draw_o = adv && rand_need;

  // encoder
  dpk_acc_rd_req_t enc_acc0_rd, enc_acc1_rd;
  dpk_acc_wr_req_t enc_acc0_wr, enc_acc1_wr;
  logic enc_done, enc_en;

  assign enc_en = seq_rm_en_i && !seq_rm_clear_i;

  dpk_rm_enc u_enc (
      .clk_i,
      .rst_ni,
      .en_i        (enc_en),
      .clear_i     (unit_clear),
      .start_i     (enc_start),
      .n1_i        (n1_q),
      .dup_i       (dup_q),
      .sym0_i      (rs_rm_sym0_i),
      .sym1_i      (rs_rm_sym1_i),
      .sym_ready_o (rm_rs_ready_o),
      .acc0_rd_o   (enc_acc0_rd),
      .acc1_rd_o   (enc_acc1_rd),
      .acc0_rdata_i(acc0_rm_rdata_i),
      .acc1_rdata_i(acc1_rm_rdata_i),
      .acc0_wr_o   (enc_acc0_wr),
      .acc1_wr_o   (enc_acc1_wr),
      .done_o      (enc_done)
  );

  assign rm_acc0_wr_o = enc_acc0_wr;
  assign rm_acc1_wr_o = enc_acc1_wr;

  // codeword reader, one word per share every eight advancing cycles
  logic ld_run_q;
  logic [2:0] ld_byte_q;
  logic ld_half_q;
  logic [7:0] ld_copy_q, ld_count_q;
  logic [AccAddrW-1:0] ld_addr_q;
  logic ld_step, ld_word_end, ld_copy_end, ld_code_end, ld_restart, fht_load;

  assign ld_step = adv && ld_run_q;
  assign ld_word_end = (ld_byte_q == 3'(BytesPerWord - 1));
  assign ld_copy_end = ld_word_end && ld_half_q;
  assign ld_code_end = ld_copy_end && (ld_copy_q == dup_q - 8'd1);
  assign ld_restart = fht_load && (ld_count_q != n1_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_run_q   <= 1'b0;
      ld_byte_q  <= '0;
      ld_half_q  <= 1'b0;
      ld_copy_q  <= '0;
      ld_count_q <= '0;
      ld_addr_q  <= '0;
    end else if (unit_clear || dec_start || ld_step || ld_restart) begin
      if (unit_clear || dec_start) begin
        ld_run_q   <= dec_start;
        ld_byte_q  <= '0;
        ld_half_q  <= 1'b0;
        ld_copy_q  <= '0;
        ld_count_q <= '0;
        ld_addr_q  <= '0;
      end else if (ld_step) begin
        ld_byte_q <= ld_byte_q + 1'b1;
        if (ld_word_end) begin
          ld_half_q <= !ld_half_q;
          ld_addr_q <= ld_addr_q + 1'b1;
        end
        if (ld_copy_end) ld_copy_q <= ld_code_end ? '0 : ld_copy_q + 1'b1;
        if (ld_code_end) begin
          ld_run_q   <= 1'b0;
          ld_count_q <= ld_count_q + 1'b1;
        end
      end else begin
        ld_run_q <= 1'b1;
      end
    end
  end

  assign rm_acc0_rd_o = (mode_q == RmEncode) ? enc_acc0_rd : '{
          cs: ld_step && (ld_byte_q == '0),
          addr: (ld_step && (ld_byte_q == '0)) ? ld_addr_q : '0
      };
  assign rm_acc1_rd_o = (mode_q == RmEncode) ? enc_acc1_rd : '{
          cs: ld_step && (ld_byte_q == '0),
          addr: (ld_step && (ld_byte_q == '0)) ? ld_addr_q : '0
      };

  // lane groups taken from the held read data
  logic tok_valid_q, tok_first_q, tok_last_q;
  logic [2:0] tok_byte_q;
  logic [Lanes-1:0] lane0_q, lane1_q;
  logic lane_valid_q, lane_first_q, lane_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= 1'b0;
      tok_first_q <= 1'b0;
      tok_last_q <= 1'b0;
      tok_byte_q <= '0;
      lane0_q <= '0;
      lane1_q <= '0;
      lane_valid_q <= 1'b0;
      lane_first_q <= 1'b0;
      lane_last_q <= 1'b0;
    end else if (unit_clear || adv) begin
      tok_valid_q <= !unit_clear && ld_step;
      tok_first_q <= !unit_clear && ld_step && (ld_copy_q == '0);
      tok_last_q <= !unit_clear && ld_step && ld_code_end;
      tok_byte_q <= (unit_clear || !ld_step) ? '0 : ld_byte_q;
      lane0_q <= (unit_clear || !tok_valid_q) ? '0 : acc0_rm_rdata_i[Lanes*tok_byte_q+:Lanes];
      lane1_q <= (unit_clear || !tok_valid_q) ? '0 : acc1_rm_rdata_i[Lanes*tok_byte_q+:Lanes];
      lane_valid_q <= !unit_clear && tok_valid_q;
      lane_first_q <= !unit_clear && tok_first_q;
      lane_last_q <= !unit_clear && tok_last_q;
    end
  end

  // randomness of the gadgets, gated by the valid flags of their stages
  logic add_valid, add_first, add_last;
  logic fht_valid0, fht_valid1;
  logic bool_valid;
  logic [IdxW:0] lvl_valid;
  logic [GadRandW-1:0] gad_rand;

  dpk_rm_rand u_rand (
      .clk_i,
      .rst_ni,
      .en_i        (adv),
      .clear_i     (unit_clear),
      .lane_valid_i(lane_valid_q),
      .a2b_valid_i (fht_valid0),
      .abs_valid_i (bool_valid),
      .cmp_valid_i (lvl_valid[IdxW-1:0]),
      .draw_i      (prng_rm_rand_i[RandUsedW-1:0]),
      .need_o      (rand_need),
      .rand_o      (gad_rand)
  );

  // conversion of eight codeword bits a cycle
  logic [Lanes-1:0][ArithW-1:0] arith0, arith1;

  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    dpk_rm_b2a #(
        .Width(ArithW)
    ) u_b2a (
        .clk_i,
        .rst_ni,
        .en_i    (adv),
        .clear_i (unit_clear),
        .bit0_i  (lane0_q[k]),
        .bit1_i  (lane1_q[k]),
        .rand_i  (gad_rand[GadB2ALsb+k*LaneRandW+:LaneRandW]),
        .arith0_o(arith0[k]),
        .arith1_o(arith1[k])
    );
  end

  dpk_conv_delay #(
      .Width(3),
      .Depth(B2ALatency)
  ) u_lane_flags (
      .clk_i,
      .rst_ni,
      .en_i   (adv),
      .clear_i(unit_clear),
      .data_i ({lane_valid_q, lane_first_q, lane_last_q}),
      .data_o ({add_valid, add_first, add_last})
  );

  // transform control
  dpk_rm_fht_state_e fht_state_q;
  logic [2:0] fht_level_q;
  logic [IdxW-1:0] fht_count_q;
  logic sum_full_q;
  logic fht_layer, fht_drain, fht_step;

  assign fht_load  = adv && (fht_state_q == FhtIdle) && sum_full_q;
  assign fht_layer = (fht_state_q == FhtLayer);
  assign fht_drain = (fht_state_q == FhtDrain);
  assign fht_step  = adv && (fht_layer || fht_drain);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fht_state_q <= FhtIdle;
      fht_level_q <= '0;
      fht_count_q <= '0;
      sum_full_q  <= 1'b0;
    end else if (unit_clear || dec_start || adv) begin
      if (unit_clear || dec_start) begin
        fht_state_q <= FhtIdle;
        fht_level_q <= '0;
        fht_count_q <= '0;
        sum_full_q  <= 1'b0;
      end else begin
        if (add_valid && add_last) sum_full_q <= 1'b1;
        else if (fht_load) sum_full_q <= 1'b0;
        if (fht_load) begin
          fht_state_q <= FhtLayer;
          fht_level_q <= '0;
        end else if (fht_step && fht_layer) begin
          fht_level_q <= fht_level_q + 1'b1;
          if (fht_level_q == 3'(Layers - 1)) begin
            fht_state_q <= FhtDrain;
            fht_level_q <= '0;
          end
        end else if (fht_step && fht_drain) begin
          fht_count_q <= fht_count_q + 1'b1;
          if (fht_count_q == '1) fht_state_q <= FhtIdle;
        end
      end
    end
  end

  logic [ArithW-1:0] offset;
  logic [ArithW-1:0] fht_value0, fht_value1;

  // share 0 alone takes 64 * rm_dup off T[0]
  assign offset = (fht_drain && (fht_count_q == '0)) ? ArithW'({dup_q, 6'd0}) : '0;

  dpk_rm_fht u_fht0 (
      .clk_i,
      .rst_ni,
      .en_i        (adv),
      .clear_i     (unit_clear),
      .sum_add_i   (add_valid),
      .sum_first_i (add_first),
      .sum_lanes_i (arith0),
      .fht_load_i  (fht_load),
      .fht_layer_i (fht_layer),
      .fht_level_i (fht_level_q),
      .fht_drain_i (fht_drain),
      .fht_offset_i(offset),
      .fht_valid_o (fht_valid0),
      .fht_value_o (fht_value0)
  );

  dpk_rm_fht u_fht1 (
      .clk_i,
      .rst_ni,
      .en_i        (adv),
      .clear_i     (unit_clear),
      .sum_add_i   (add_valid),
      .sum_first_i (add_first),
      .sum_lanes_i (arith1),
      .fht_load_i  (fht_load),
      .fht_layer_i (fht_layer),
      .fht_level_i (fht_level_q),
      .fht_drain_i (fht_drain),
      .fht_offset_i('0),
      .fht_valid_o (fht_valid1),
      .fht_value_o (fht_value1)
  );

  // back to boolean shares
  logic [ArithW-1:0] bool0, bool1;

  dpk_conv_a2b #(
      .Width(ArithW)
  ) u_a2b (
      .clk_i,
      .rst_ni,
      .en_i        (adv),
      .clear_i     (unit_clear),
      .in_valid_i  (fht_valid0),
      .in_arith0_i (fht_value0),
      .in_arith1_i (fht_value1),
      .rand_i      (gad_rand[GadA2BLsb+:A2BRandW]),
      .out_valid_o (bool_valid),
      .out_share0_o(bool0),
      .out_share1_o(bool1)
  );

  // magnitudes, then the tournament
  logic [IdxW:0][RecW-1:0] lvl_rec0, lvl_rec1;

  dpk_rm_abs u_abs (
      .clk_i,
      .rst_ni,
      .en_i       (adv),
      .clear_i    (unit_clear),
      .in_valid_i (bool_valid),
      .in_value0_i(bool0),
      .in_value1_i(bool1),
      .rand_i     (gad_rand[GadAbsLsb+:AbsRandW]),
      .out_valid_o(lvl_valid[0]),
      .out_rec0_o (lvl_rec0[0]),
      .out_rec1_o (lvl_rec1[0])
  );

  for (genvar t = 0; t < IdxW; t++) begin : g_level
    dpk_rm_cmp #(
        .Level(t)
    ) u_cmp (
        .clk_i,
        .rst_ni,
        .en_i       (adv),
        .clear_i    (unit_clear),
        .in_valid_i (lvl_valid[t]),
        .in_rec0_i  (lvl_rec0[t]),
        .in_rec1_i  (lvl_rec1[t]),
        .rand_i     (gad_rand[cmp_gadget_lsb(t)+:cmp_rand_width(t)]),
        .out_valid_o(lvl_valid[t+1]),
        .out_rec0_o (lvl_rec0[t+1]),
        .out_rec1_o (lvl_rec1[t+1])
    );
  end

  // decoded symbols, with bit 7 set for a non-negative T[x]
  logic [7:0] sym0_q, sym1_q, sym_count_q;
  logic sym_last_q, sym_load, dec_end;
  logic [RecW-1:0] win0, win1;

  assign win0 = lvl_rec0[IdxW];
  assign win1 = lvl_rec1[IdxW];
  assign sym_load = adv && lvl_valid[IdxW];
  assign dec_end = sym_take && sym_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_valid_q <= 1'b0;
      sym_last_q <= 1'b0;
      sym0_q <= '0;
      sym1_q <= '0;
      sym_count_q <= '0;
    end else if (unit_clear || dec_start || sym_load || sym_take) begin
      if (unit_clear || dec_start) begin
        sym_valid_q <= 1'b0;
        sym_last_q <= 1'b0;
        sym0_q <= '0;
        sym1_q <= '0;
        sym_count_q <= '0;
      end else if (sym_load) begin
        sym_valid_q <= 1'b1;
        sym_last_q <= (sym_count_q == n1_q - 8'd1);
        sym0_q <= {!win0[SignBit], win0[RecW-1-:IdxW]};
        sym1_q <= {win1[SignBit], win1[RecW-1-:IdxW]};
        sym_count_q <= sym_count_q + 1'b1;
      end else begin
        sym_valid_q <= 1'b0;
        sym_last_q <= 1'b0;
        sym0_q <= '0;
        sym1_q <= '0;
      end
    end
  end

  // symbols are offered only while enabled, since a take needs the enable
  assign rm_rs_sym0_o = '{valid: seq_rm_en_i && sym_valid_q, last: sym_last_q, data: sym0_q};
  assign rm_rs_sym1_o = '{valid: seq_rm_en_i && sym_valid_q, last: sym_last_q, data: sym1_q};

  // decoder run and completion
  logic done_q;

  // the pipeline stops with the last symbol in the output register, so that the number of
  // advancing cycles does not depend on when the consumer takes it
  logic dec_last_load;

  assign dec_last_load = sym_load && (sym_count_q == n1_q - 8'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dec_busy_q <= 1'b0;
    else if (unit_clear || start || dec_last_load) dec_busy_q <= !unit_clear && dec_start;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_q <= 1'b0;
    else if (unit_clear || start || dec_end || enc_done)
      done_q <= !unit_clear && !start && (dec_end || enc_done || done_q);
  end

  assign rm_seq_done_o = seq_rm_en_i && done_q;

  // the two share domains step together, and the top of the window is left unused
  logic unused_inputs;

  assign unused_inputs = ^{fht_valid1, prng_rm_rand_i[RandSampW-1:RandUsedW], seq_all_param_i};

endmodule
