module dpk_keccak
  import dpk_pkg::*;
  import dpk_keccak_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              seq_keccak_en_i,
    input  logic                              seq_keccak_clear_i,
    input  logic                              seq_keccak_start_i,
    input  dpk_keccak_cmd_t                   seq_keccak_cmd_i,
    output logic                              keccak_seq_done_o,
    input  dpk_strm_t                         abs_strm0_i,
    input  dpk_strm_t                         abs_strm1_i,
    output logic                              keccak_abs_ready_o,
    output dpk_strm_t                         keccak_sqz_strm0_o,
    output dpk_strm_t                         keccak_sqz_strm1_o,
    input  logic                              sqz_ready_i,
    input  logic            [RandKeccakW-1:0] prng_keccak_rand_i,
    input  logic                              prng_keccak_valid_i,
    output logic                              keccak_prng_draw_o,
    output logic                              keccak_prng_want_o
);

  logic enable, clear, start, restart;

  dpk_keccak_sponge_e sponge_q, sponge_d;
  logic public_q, public_d;
  logic sha3_q, sha3_d;
  logic rate72_q, rate72_d;
  logic endless_q, endless_d;
  logic padded_q, padded_d;
  logic [7:0] dom_q, dom_d;
  logic dom_last_q, dom_last_d;
  logic [ByteLenW-1:0] abs_left_q, abs_left_d;
  logic [SpongeWordW-1:0] sqz_words_q, sqz_words_d;
  logic [ByteIdxW-1:0] sqz_tail_q, sqz_tail_d;
  logic [ByteIdxW-1:0] fill_q, fill_d;
  logic [KeccakLaneW-1:0] acc0_q, acc0_d, acc1_q, acc1_d;
  logic [LaneIdxW-1:0] lane_q, lane_d, lane_next;
  logic [PhaseW-1:0] phase_q, phase_d;
  logic [RoundW-1:0] round_q, round_d, iota_round;
  logic done_q, done_d;
  dpk_strm_t sqz0_q, sqz0_d, sqz1_q, sqz1_d;
  logic [KeccakLaneW-1:0] sqz_open_q, sqz_open_d;

  logic abs_fire, abs_done, block_full;
  logic [LaneIdxW-1:0] rate_lanes;
  logic [7:0] suffix;
  logic [StrbW-1:0] abs_strb;
  logic [ByteIdxW:0] abs_count, pad_total;
  logic [ByteIdxW-1:0] abs_fill;
  logic [KeccakLaneW-1:0] abs_mask;
  logic [AlignW-1:0] align0, align1;
  logic [KeccakLaneW-1:0] pad_lane0;
  logic lane_emit, pad_emit;
  logic chi_issue, linear_step, perm_final, perm_advance;
  logic sqz_room, sqz_load, sqz_fire, sqz_final;
  logic writeback_valid;
  logic [GroupW-1:0] writeback_group, issue_group;
  logic [StrbW-1:0] sqz_strb;
  logic [KeccakLaneW-1:0] sqz_mask, lane0, lane1, open0, open1;
  logic [RateW-1:0] rate_xor0, rate_xor1;
  dpk_keccak_share_op_e share_op;
  dpk_keccak_state_t state0, state1;
  dpk_keccak_chi_t chi0, chi1;
  logic unused_stream;

  assign enable = seq_keccak_en_i;
  assign clear = enable && seq_keccak_clear_i;
  assign start = enable && seq_keccak_start_i && !seq_keccak_clear_i;
  assign restart = seq_keccak_clear_i || seq_keccak_start_i;

  // the byte count comes from the command, so last and the share 1 framing only feed the checker
  assign unused_stream = ^{abs_strm0_i.last, abs_strm1_i.valid, abs_strm1_i.last, abs_strm1_i.strb};

  // absorb handshake
  assign keccak_abs_ready_o = enable && sponge_q == SpongeAbsorb;
  assign abs_fire = keccak_abs_ready_o && abs_strm0_i.valid;
  assign lane_next = lane_q + LaneIdxW'(1);
  assign rate_lanes = rate72_q ? LaneIdxW'(Rate72Lanes) : LaneIdxW'(RateLanes);
  assign block_full = lane_next == rate_lanes;

  // bytes taken from a beat, never past the command's count
  assign abs_strb = abs_strm0_i.strb & ((abs_left_q < ByteLenW'(StrbW)) ? tail_strb(
      abs_left_q[ByteIdxW-1:0]
  ) : '1);
  assign abs_count = strb_count(abs_strb);
  assign abs_mask = strb_mask(abs_strb);
  assign abs_fill = fill_q + abs_count[ByteIdxW-1:0];
  assign abs_done = abs_left_q == ByteLenW'(abs_count);
  // strobes are low-contiguous, so one strobe bit tells whether the held lane fills up
  assign lane_emit = abs_strb[ByteIdxW'(StrbW-1)-fill_q];

  // beats land behind the bytes already held, one share at a time
  assign align0 = AlignW'(abs_strm0_i.data & abs_mask) << {fill_q, 3'b000} | AlignW'(acc0_q);
  assign align1 = AlignW'(abs_strm1_i.data & abs_mask) << {fill_q, 3'b000} | AlignW'(acc1_q);

  // a pending domain byte goes behind the held bytes, and a full lane goes out before the suffix
  assign pad_total = {1'b0, fill_q} + (ByteIdxW + 1)'(dom_last_q);
  assign pad_emit = pad_total[ByteIdxW];
  assign pad_lane0 = acc0_q | (dom_last_q ? KeccakLaneW'(dom_q) << {fill_q, 3'b000} : '0);
  assign suffix = sha3_q ? 8'h06 : 8'h1f;

  // permutation schedule
  assign linear_step = phase_q == PhaseLinear && round_q != RoundW'(Rounds);
  assign chi_issue = sponge_q == SpongePerm && phase_q != PhaseLinear;
  assign perm_final = round_q == RoundW'(Rounds);
  assign perm_advance = enable && sponge_q == SpongePerm && (!chi_issue || prng_keccak_valid_i);
  assign keccak_prng_want_o = enable && !restart && chi_issue;
  assign keccak_prng_draw_o = keccak_prng_want_o && prng_keccak_valid_i;
  assign issue_group = GroupW'(phase_q - PhaseW'(1));

  // chi write-back trails its issue by one cycle, and the last group lands with the next linear step
  always_comb begin
    writeback_valid = 1'b0;
    writeback_group = GroupW'(ChiGroups - 1);
    iota_round = round_q;
    if (sponge_q == SpongePerm) begin
      if (phase_q >= PhaseW'(2)) begin
        writeback_valid = 1'b1;
        writeback_group = GroupW'(phase_q - PhaseW'(2));
      end else if (phase_q == PhaseLinear && round_q != '0) begin
        writeback_valid = 1'b1;
        iota_round = round_q - RoundW'(1);
      end
    end
  end

  // squeeze handshake
  assign sqz_fire  = enable && sqz0_q.valid && sqz_ready_i;
  assign sqz_room  = !sqz0_q.valid || sqz_ready_i;
  assign sqz_load  = enable && sponge_q == SpongeSqueeze && sqz_room;
  assign sqz_final = !endless_q && sqz_words_q == SpongeWordW'(1);

  // sponge control
  always_comb begin
    sponge_d = sponge_q;
    public_d = public_q;
    sha3_d = sha3_q;
    rate72_d = rate72_q;
    endless_d = endless_q;
    padded_d = padded_q;
    dom_d = dom_q;
    dom_last_d = dom_last_q;
    abs_left_d = abs_left_q;
    sqz_words_d = sqz_words_q;
    sqz_tail_d = sqz_tail_q;
    fill_d = fill_q;
    acc0_d = acc0_q;
    acc1_d = acc1_q;
    lane_d = lane_q;
    phase_d = phase_q;
    round_d = round_q;
    done_d = 1'b0;

    if (clear) begin
      sponge_d = SpongeIdle;
      public_d = 1'b0;
      sha3_d = 1'b0;
      rate72_d = 1'b0;
      endless_d = 1'b0;
      padded_d = 1'b0;
      dom_d = '0;
      dom_last_d = 1'b0;
      abs_left_d = '0;
      sqz_words_d = '0;
      sqz_tail_d = '0;
      fill_d = '0;
      acc0_d = '0;
      acc1_d = '0;
      lane_d = '0;
      phase_d = '0;
      round_d = '0;
    end else if (start) begin
      sponge_d = seq_keccak_cmd_i.absorb_bytes == '0 ? SpongePad : SpongeAbsorb;
      public_d = seq_keccak_cmd_i.public_out;
      sha3_d = seq_keccak_cmd_i.sha3;
      rate72_d = seq_keccak_cmd_i.rate72;
      endless_d = seq_keccak_cmd_i.squeeze_bytes == '0;
      padded_d = 1'b0;
      dom_d = seq_keccak_cmd_i.dom;
      dom_last_d = !seq_keccak_cmd_i.dom_first;
      abs_left_d = seq_keccak_cmd_i.absorb_bytes;
      sqz_words_d = words_of_bytes(seq_keccak_cmd_i.squeeze_bytes);
      sqz_tail_d = seq_keccak_cmd_i.squeeze_bytes[ByteIdxW-1:0];
      // a leading domain byte is the first held byte of share 0
      fill_d = ByteIdxW'(seq_keccak_cmd_i.dom_first);
      acc0_d = seq_keccak_cmd_i.dom_first ? KeccakLaneW'(seq_keccak_cmd_i.dom) : '0;
      acc1_d = '0;
      lane_d = '0;
      phase_d = '0;
      round_d = '0;
    end else begin
      unique case (sponge_q)
        SpongeAbsorb: begin
          if (abs_fire) begin
            abs_left_d = abs_left_q - ByteLenW'(abs_count);
            fill_d = abs_fill;
            if (lane_emit) begin
              acc0_d = KeccakLaneW'(align0[AlignW-1:KeccakLaneW]);
              acc1_d = KeccakLaneW'(align1[AlignW-1:KeccakLaneW]);
              if (block_full) begin
                lane_d   = '0;
                sponge_d = SpongePerm;
              end else begin
                lane_d = lane_next;
                if (abs_done) sponge_d = SpongePad;
              end
            end else begin
              acc0_d = align0[KeccakLaneW-1:0];
              acc1_d = align1[KeccakLaneW-1:0];
              if (abs_done) sponge_d = SpongePad;
            end
          end
        end

        SpongePad: begin
          fill_d = '0;
          acc0_d = '0;
          acc1_d = '0;
          dom_last_d = 1'b0;
          if (pad_emit && !block_full) begin
            lane_d = lane_next;
          end else begin
            lane_d   = '0;
            padded_d = !pad_emit;
            sponge_d = SpongePerm;
          end
        end

        SpongePerm: begin
          if (perm_advance) begin
            if (perm_final) begin
              phase_d = PhaseLinear;
              round_d = '0;
              if (padded_q) begin
                sponge_d = SpongeSqueeze;
              end else if (abs_left_q != '0) begin
                sponge_d = SpongeAbsorb;
              end else begin
                sponge_d = SpongePad;
              end
            end else if (phase_q == PhaseLastChi) begin
              phase_d = PhaseLinear;
              round_d = round_q + RoundW'(1);
            end else begin
              phase_d = phase_q + PhaseW'(1);
            end
          end
        end

        SpongeSqueeze: begin
          if (sqz_load) begin
            if (!endless_q) begin
              sqz_words_d = sqz_words_q - SpongeWordW'(1);
            end
            if (sqz_final) begin
              sponge_d = SpongeDrain;
            end else if (block_full) begin
              lane_d   = '0;
              sponge_d = SpongePerm;
            end else begin
              lane_d = lane_next;
            end
          end
        end

        SpongeDrain: begin
          if (!sqz0_q.valid || sqz_fire) begin
            sponge_d = SpongeIdle;
            done_d   = 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sponge_q <= SpongeIdle;
      public_q <= 1'b0;
      sha3_q <= 1'b0;
      rate72_q <= 1'b0;
      endless_q <= 1'b0;
      padded_q <= 1'b0;
      dom_q <= '0;
      dom_last_q <= 1'b0;
      abs_left_q <= '0;
      sqz_words_q <= '0;
      sqz_tail_q <= '0;
      fill_q <= '0;
      acc0_q <= '0;
      acc1_q <= '0;
      lane_q <= '0;
      phase_q <= '0;
      round_q <= '0;
      done_q <= 1'b0;
    end else if (enable) begin
      sponge_q <= sponge_d;
      public_q <= public_d;
      sha3_q <= sha3_d;
      rate72_q <= rate72_d;
      endless_q <= endless_d;
      padded_q <= padded_d;
      dom_q <= dom_d;
      dom_last_q <= dom_last_d;
      abs_left_q <= abs_left_d;
      sqz_words_q <= sqz_words_d;
      sqz_tail_q <= sqz_tail_d;
      fill_q <= fill_d;
      acc0_q <= acc0_d;
      acc1_q <= acc1_d;
      lane_q <= lane_d;
      phase_q <= phase_d;
      round_q <= round_d;
      done_q <= done_d;
    end
  end

  assign keccak_seq_done_o = enable && done_q;

  // rate words, sharewise; the domain byte and the pad go to share 0 only
  always_comb begin
    rate_xor0 = '0;
    rate_xor1 = '0;
    for (int lane = 0; lane < RateLanes; lane++) begin
      if (lane_q == LaneIdxW'(lane)) begin
        if (sponge_q == SpongeAbsorb && abs_fire && lane_emit) begin
          rate_xor0[lane*KeccakLaneW+:KeccakLaneW] = align0[KeccakLaneW-1:0];
          rate_xor1[lane*KeccakLaneW+:KeccakLaneW] = align1[KeccakLaneW-1:0];
        end else if (sponge_q == SpongePad) begin
          rate_xor0[lane*KeccakLaneW+:KeccakLaneW] = pad_emit ? pad_lane0 :
              pad_lane0 | (KeccakLaneW'(suffix) << {pad_total[ByteIdxW-1:0], 3'b000});
          rate_xor1[lane*KeccakLaneW+:KeccakLaneW] = acc1_q;
        end
      end
    end

    // the final pad bit closes the block that takes the suffix
    if (sponge_q == SpongePad && !pad_emit) begin
      if (rate72_q) rate_xor0[8*Rate72Bytes-1-:8] ^= 8'h80;
      else rate_xor0[RateW-1-:8] ^= 8'h80;
    end
  end

  always_comb begin
    share_op = ShareHold;
    if (clear || start) begin
      share_op = ShareClear;
    end else begin
      unique case (sponge_q)
        SpongeAbsorb: share_op = abs_fire ? ShareXor : ShareHold;
        SpongePad: share_op = ShareXor;
        SpongePerm: begin
          if (perm_advance) begin
            if (linear_step) begin
              share_op = ShareLinear;
            end else if (writeback_valid) begin
              share_op = ShareChi;
            end
          end
        end
        default: share_op = ShareHold;
      endcase
    end
  end

  // one state register per share
  dpk_keccak_share u_share0 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .en_i             (enable),
      .op_i             (share_op),
      .rate_xor_i       (rate_xor0),
      .writeback_valid_i(writeback_valid),
      .writeback_group_i(writeback_group),
      .chi_i            (chi0),
      .iota_i           (round_constant(iota_round)),
      .state_o          (state0)
  );

  dpk_keccak_share u_share1 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .en_i             (enable),
      .op_i             (share_op),
      .rate_xor_i       (rate_xor1),
      .writeback_valid_i(writeback_valid),
      .writeback_group_i(writeback_group),
      .chi_i            (chi1),
      .iota_i           ('0),
      .state_o          (state1)
  );

  dpk_keccak_chi u_chi (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (keccak_prng_draw_o),
      .clear_i (enable && restart),
      .group_i (issue_group),
      .state0_i(state0),
      .state1_i(state1),
      .rand_i  (prng_keccak_rand_i),
      .chi0_o  (chi0),
      .chi1_o  (chi1)
  );

  // Squeeze stage. A public result is recombined into its own opening register, so the share
  // registers never see the other share. Both lanes are gated by the public flag ahead of the xor
  // to keep a secret squeeze off it.
  assign lane0 = rate_lane(state0, lane_q);
  assign lane1 = rate_lane(state1, lane_q);
  assign open0 = lane0 & {KeccakLaneW{public_q}};
  assign open1 = lane1 & {KeccakLaneW{public_q}};
  assign sqz_strb = sqz_final && sqz_tail_q != '0 ? tail_strb(sqz_tail_q) : '1;
  assign sqz_mask = strb_mask(sqz_strb);

  always_comb begin
    sqz0_d = sqz0_q;
    sqz1_d = sqz1_q;
    sqz_open_d = sqz_open_q;
    if (clear || start) begin
      sqz0_d = '0;
      sqz1_d = '0;
      sqz_open_d = '0;
    end else if (sqz_load) begin
      sqz0_d.valid = 1'b1;
      sqz0_d.last  = sqz_final;
      sqz0_d.strb  = sqz_strb;
      sqz0_d.data  = lane0 & {KeccakLaneW{!public_q}} & sqz_mask;
      sqz1_d.valid = 1'b1;
      sqz1_d.last  = sqz_final;
      sqz1_d.strb  = sqz_strb;
      sqz1_d.data  = lane1 & {KeccakLaneW{!public_q}} & sqz_mask;
      sqz_open_d   = (open0 ^ open1) & sqz_mask;
    end else if (sqz_fire) begin
      sqz0_d = '0;
      sqz1_d = '0;
      sqz_open_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sqz0_q <= '0;
      sqz1_q <= '0;
      sqz_open_q <= '0;
    end else if (enable) begin
      sqz0_q <= sqz0_d;
      sqz1_q <= sqz1_d;
      sqz_open_q <= sqz_open_d;
    end
  end

  always_comb begin
    keccak_sqz_strm0_o = sqz0_q;
    keccak_sqz_strm0_o.data = sqz0_q.data | sqz_open_q;
    keccak_sqz_strm1_o = sqz1_q;
    keccak_sqz_strm0_o.valid = enable && sqz0_q.valid;
    keccak_sqz_strm1_o.valid = enable && sqz1_q.valid;
  end

endmodule
