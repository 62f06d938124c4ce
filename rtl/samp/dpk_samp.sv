module dpk_samp
  import dpk_pkg::*;
  import dpk_conv_pkg::*;
  import dpk_samp_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              seq_samp_en_i,
    input  logic                              seq_samp_clear_i,
    input  logic                              seq_samp_start_i,
    input  dpk_samp_cmd_t                     seq_samp_cmd_i,
    output logic                              samp_seq_done_o,
    input  dpk_param_t                        seq_all_param_i,
    input  dpk_strm_t                         keccak_samp_strm0_i,
    input  dpk_strm_t                         keccak_samp_strm1_i,
    output logic                              samp_keccak_ready_o,
    output dpk_coef_req_t                     samp_coef0_req_o,
    output dpk_coef_req_t                     samp_coef1_req_o,
    input  logic              [    CoefW-1:0] coef0_samp_rdata_i,
    input  logic              [    CoefW-1:0] coef1_samp_rdata_i,
    output dpk_dense_req_t                    samp_dense_req_o,
    input  logic              [RandSampW-1:0] prng_samp_rand_i,
    input  logic                              prng_samp_valid_i,
    output logic                              samp_prng_draw_o,
    output logic                              samp_conv_adv_o,
    output logic              [ConvRandW-1:0] samp_conv_rand_o,
    output dpk_conv_b2a_in_t                  samp_conv_b2a0_o,
    output dpk_conv_b2a_in_t                  samp_conv_b2a1_o,
    input  dpk_conv_b2a_out_t                 conv_samp_b2a0_i,
    input  dpk_conv_b2a_out_t                 conv_samp_b2a1_i,
    output dpk_conv_red_in_t                  samp_conv_red0_o,
    output dpk_conv_red_in_t                  samp_conv_red1_o,
    input  dpk_conv_red_out_t                 conv_samp_red0_i,
    input  dpk_conv_red_out_t                 conv_samp_red1_i
);

  localparam int unsigned SettleCycles = MatchLatency + 2;
  localparam int unsigned BlockSamples = 48;

  dpk_samp_state_e state_q, state_d;
  logic samp_clear, rand_en, ctrl_en, pipe_en, match_en;
  logic in_pipe, in_match;
  logic word_fill_busy;

  assign samp_clear = seq_samp_en_i && seq_samp_clear_i;

  // the sample pipeline and the compares draw randomness only in their own states, and their
  // control waits with them
  assign in_pipe = (state_q == StFill) || (state_q == StDrain) || word_fill_busy;
  assign in_match = (state_q == StLoad) || (state_q == StPass) || (state_q == StSettle) ||
      (state_q == StChain) || (state_q == StSelect);
  assign rand_en = seq_samp_en_i && !seq_samp_clear_i && prng_samp_valid_i;
  assign pipe_en = rand_en && in_pipe;
  assign match_en = rand_en && in_match;
  assign ctrl_en = samp_clear || (seq_samp_en_i && (!(in_pipe || in_match) || prng_samp_valid_i));

  assign samp_prng_draw_o = pipe_en || match_en;
  assign samp_conv_adv_o = pipe_en;

  // command
  logic [1:0] vectors_q;
  logic [7:0] weight_q;
  logic [CoefAddrW-1:0] base_q;
  logic word_mode_q;
  logic be_q, chunk_q, pad_q;
  logic start;

  assign start = seq_samp_en_i && !seq_samp_clear_i && seq_samp_start_i && (state_q == StIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vectors_q <= '0;
      weight_q <= '0;
      base_q <= '0;
      word_mode_q <= 1'b0;
      be_q <= 1'b0;
      chunk_q <= 1'b0;
      pad_q <= 1'b0;
    end else if (samp_clear || start) begin
      vectors_q <= samp_clear ? '0 : seq_samp_cmd_i.vectors;
      weight_q <= samp_clear ? '0 : seq_samp_cmd_i.weight;
      base_q <= samp_clear ? '0 : seq_samp_cmd_i.base;
      word_mode_q <= !samp_clear && (seq_samp_cmd_i.mode == SampFixedWeight);
      be_q <= !samp_clear && seq_samp_cmd_i.be && (seq_samp_cmd_i.mode == SampFixedWeightRej);
      chunk_q <= !samp_clear && seq_samp_cmd_i.chunk && (seq_samp_cmd_i.mode == SampFixedWeightRej);
      pad_q <= !samp_clear && seq_samp_cmd_i.pad && (seq_samp_cmd_i.mode == SampFixedWeight);
    end
  end

  // in word mode the conversions after B2A and the threshold compare run on zeros, and their
  // randomness goes to the scaling and the collision chain
  logic [ConvRandW-1:0] conv_rand;

  assign conv_rand = prng_samp_rand_i[SampRandConvLsb+:ConvRandW];
  assign samp_conv_rand_o = word_mode_q ? ConvRandW'(conv_rand[B2ARandW-1:0]) : conv_rand;

  if (SampRandChainLsb + ChainRandW > SampRandMatchLsb) begin : g_word_rand_check
    $error("word mode randomness overlaps the compare slices");
  end

  // word mode sample counts
  localparam int unsigned PtrW = CoefAddrW + 1;

  logic [PtrW-1:0] word_total, word_slots, word_needed, extract_count_q, word_count_q;

  // with pad an odd vector leaves the upper half of its last stream word unused
  assign word_total  = PtrW'(vectors_q) * PtrW'(weight_q);
  assign word_slots  = PtrW'(vectors_q) * (PtrW'(weight_q) + PtrW'(pad_q && weight_q[0]));
  assign word_needed = (word_slots + PtrW'(1)) >> 1;

  // runs are the chunks of the key sampler and the vectors of word mode. With chunk or pad set,
  // every run starts on a new stream word, and the bytes before that word leave with the run's
  // last value.
  logic [7:0] run_left_q;
  logic [2:0] run_low, run_tail, skip;
  logic run_last;
  logic [BlockCountW-1:0] chunk_words;

  assign run_low = weight_q[2:0] + {weight_q[1:0], 1'b0};
  assign run_tail = word_mode_q ? {pad_q && weight_q[0], 2'b00} : chunk_q ? 3'd0 - run_low : 3'd0;
  assign run_last = (run_left_q == 8'd1);
  assign chunk_words = BlockCountW'((PtrW'(weight_q) * PtrW'(SampleBytes) + PtrW'(7)) >> 3);

  logic chunk_hold;

  // squeeze bytes, one buffer per share
  logic [BufferCountW-1:0] byte_count, sample_bytes;
  logic [BlockCountW-1:0] block_words_q, block_limit;
  logic [B2AW-1:0] head0, head1;
  logic extract, take_word, word_room, block_open, sample_ready;
  logic vect_ready, vect_take;

  assign sample_bytes = word_mode_q ? BufferCountW'(WordSampleBytes) : BufferCountW'(SampleBytes);
  assign block_open = word_mode_q ? (word_fill_busy && (word_count_q != word_needed))
      : ((state_q == StFill) && (block_words_q != block_limit));
  assign sample_ready = (byte_count >= sample_bytes) &&
      (!word_mode_q || (extract_count_q != word_total));
  assign extract = pipe_en && ((state_q == StFill) || word_mode_q) && sample_ready;
  assign skip = (extract && run_last) ? run_tail : 3'd0;
  assign block_limit = chunk_hold ? chunk_words : BlockCountW'(BlockWords);
  assign vect_ready = seq_samp_en_i && !seq_samp_clear_i && (state_q == StVect);
  assign samp_keccak_ready_o = (pipe_en && block_open && word_room) || vect_ready;
  assign take_word = pipe_en && block_open && word_room && keccak_samp_strm0_i.valid;
  assign vect_take = vect_ready && keccak_samp_strm0_i.valid;

  dpk_samp_bytes u_bytes (
      .clk_i,
      .rst_ni,
      .clear_i    (samp_clear || start),
      .word_mode_i(word_mode_q),
      .extract_i  (extract),
      .skip_i     (skip),
      .take_i     (take_word),
      .data0_i    (keccak_samp_strm0_i.data),
      .data1_i    (keccak_samp_strm1_i.data),
      .count_o    (byte_count),
      .room_o     (word_room),
      .head0_o    (head0),
      .head1_o    (head1)
  );

  // conversion to arithmetic shares
  logic [SampleW-1:0] sample0, sample1;
  logic [B2AW-1:0] word0_in, word1_in;

  logic [SampleW-1:0] value0, value1;

  assign value0 = be_q ? {head0[7:0], head0[15:8], head0[23:16]} : head0[SampleW-1:0];
  assign value1 = be_q ? {head1[7:0], head1[15:8], head1[23:16]} : head1[SampleW-1:0];
  assign sample0 = (extract && !word_mode_q) ? value0 : '0;
  assign sample1 = (extract && !word_mode_q) ? value1 : '0;
  assign word0_in = (extract && word_mode_q) ? head0 : B2AW'(sample0);
  assign word1_in = (extract && word_mode_q) ? head1 : B2AW'(sample1);
  assign samp_conv_b2a0_o = '{valid: extract, value: word0_in};
  assign samp_conv_b2a1_o = '{valid: extract, value: word1_in};

  // threshold compare, whose carry alone is opened
  logic thr_cout0, thr_cout1;
  logic [1:0] unused_thr;
  logic [SampleW-1:0] unused_thr_sum0, unused_thr_sum1;

  dpk_conv_adder #(
      .Width  (SampleW),
      .PublicY(1'b1),
      .KeepSum(1'b0)
  ) u_threshold (
      .clk_i,
      .rst_ni,
      .en_i   (pipe_en),
      .clear_i(samp_clear),
      .x0_i   (sample0),
      .x1_i   (sample1),
      .y0_i   (~seq_all_param_i.threshold),
      .y1_i   ('0),
      .cin0_i (1'b1),
      .cin1_i (1'b0),
      .rand_i (word_mode_q ? '0 : prng_samp_rand_i[SampRandThresholdLsb+:ThresholdRandW]),
      .sum0_o (unused_thr_sum0),
      .sum1_o (unused_thr_sum1),
      .tap0_o (unused_thr[0]),
      .tap1_o (unused_thr[1]),
      .cout0_o(thr_cout0),
      .cout1_o(thr_cout1)
  );

  logic slot_at_threshold;

  dpk_conv_delay #(
      .Width(1),
      .Depth(ThresholdLatency - 1)
  ) u_slot (
      .clk_i,
      .rst_ni,
      .en_i   (pipe_en),
      .clear_i(samp_clear),
      .data_i (extract),
      .data_o (slot_at_threshold)
  );

  logic below_threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) below_threshold_q <= 1'b0;
    else if (pipe_en || samp_clear)
      below_threshold_q <= !samp_clear && slot_at_threshold && !(thr_cout0 ^ thr_cout1);
  end

  logic accept_at_output;

  dpk_conv_delay #(
      .Width(1),
      .Depth(AcceptDelay)
  ) u_accept (
      .clk_i,
      .rst_ni,
      .en_i   (pipe_en),
      .clear_i(samp_clear),
      .data_i (below_threshold_q),
      .data_o (accept_at_output)
  );

  // sharewise barrett reduction
  logic [ReduceW-1:0] rem0, rem1;
  logic rem_carry0, rem_carry1, rem_valid;
  logic unused_b2a;

  assign unused_b2a = conv_samp_b2a1_i.valid;

  dpk_samp_barrett u_barrett0 (
      .clk_i,
      .rst_ni,
      .en_i   (pipe_en),
      .clear_i(samp_clear),
      .n_i    (seq_all_param_i.n),
      .n_mu_i (seq_all_param_i.n_mu),
      .value_i(conv_samp_b2a0_i.arith[SampleW-1:0]),
      .carry_i(conv_samp_b2a0_i.carry_sample),
      .rem_o  (rem0),
      .carry_o(rem_carry0)
  );

  dpk_samp_barrett u_barrett1 (
      .clk_i,
      .rst_ni,
      .en_i   (pipe_en),
      .clear_i(samp_clear),
      .n_i    (seq_all_param_i.n),
      .n_mu_i (seq_all_param_i.n_mu),
      .value_i(conv_samp_b2a1_i.arith[SampleW-1:0]),
      .carry_i(conv_samp_b2a1_i.carry_sample),
      .rem_o  (rem1),
      .carry_o(rem_carry1)
  );

  dpk_conv_delay #(
      .Width(1),
      .Depth(BarrettLatency)
  ) u_rem_valid (
      .clk_i,
      .rst_ni,
      .en_i   (pipe_en),
      .clear_i(samp_clear),
      .data_i (conv_samp_b2a0_i.valid),
      .data_o (rem_valid)
  );

  assign samp_conv_red0_o = word_mode_q ? '0 : '{
          valid: rem_valid,
          arith: A2BW'(rem0),
          carry: rem_carry0
      };
  assign samp_conv_red1_o = word_mode_q ? '0 : '{
          valid: rem_valid,
          arith: A2BW'(rem1),
          carry: rem_carry1
      };

  // word mode scaling
  // n - i counts down beside i, so no subtraction sits in front of the multipliers
  logic [NW-1:0] scale_index_q, scale_span_q;
  logic scale_in, scale_valid, scale_wrap;
  logic [SupportW-1:0] support0, support1;

  assign scale_in   = word_mode_q && conv_samp_b2a0_i.valid;
  assign scale_wrap = (scale_index_q == NW'(weight_q) - NW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_index_q <= '0;
      scale_span_q  <= '0;
    end else if (samp_clear) begin
      scale_index_q <= '0;
      scale_span_q  <= '0;
    end else if (start) begin
      scale_index_q <= '0;
      scale_span_q  <= seq_all_param_i.n;
    end else if (pipe_en && scale_in) begin
      scale_index_q <= scale_wrap ? '0 : scale_index_q + NW'(1);
      scale_span_q  <= scale_wrap ? seq_all_param_i.n : scale_span_q - NW'(1);
    end
  end

  // the scaling and chain slices belong to the key sampler's conversions outside word mode
  logic [ScaleRandW-1:0] scale_rand;
  logic [ChainRandW-1:0] chain_rand;

  assign scale_rand = word_mode_q ? prng_samp_rand_i[SampRandScaleLsb+:ScaleRandW] : '0;
  assign chain_rand = word_mode_q ? prng_samp_rand_i[SampRandChainLsb+:ChainRandW] : '0;

  dpk_samp_scale u_scale (
      .clk_i,
      .rst_ni,
      .en_i       (pipe_en),
      .clear_i    (samp_clear),
      .in_valid_i (scale_in),
      .in_arith0_i(scale_in ? conv_samp_b2a0_i.arith : '0),
      .in_arith1_i(scale_in ? conv_samp_b2a1_i.arith : '0),
      .in_carry0_i(scale_in && conv_samp_b2a0_i.carry_word),
      .in_carry1_i(scale_in && conv_samp_b2a1_i.carry_word),
      .index_i    (scale_index_q),
      .span_i     (scale_span_q),
      .rand_i     (scale_rand),
      .out_valid_o(scale_valid),
      .support0_o (support0),
      .support1_o (support1)
  );

  // samples in flight
  logic [InflightW-1:0] inflight_q;
  logic sample_out, word_out, leave, store;
  logic unused_red;

  assign sample_out = pipe_en && conv_samp_red0_i.valid;
  assign word_out = pipe_en && scale_valid;
  assign leave = sample_out || word_out;
  assign store = word_mode_q ? word_out : sample_out && accept_at_output;
  assign unused_red = conv_samp_red1_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inflight_q <= '0;
    else if (samp_clear || extract || leave)
      inflight_q <= samp_clear ? '0 : inflight_q + InflightW'(extract) - InflightW'(leave);
  end

  // word mode fills in the background while the finished vectors are checked
  assign word_fill_busy = word_mode_q && (state_q != StIdle) && (state_q != StDone) &&
      !((extract_count_q == word_total) && (inflight_q == '0));

  // slot pointers: next output slot, next stream sample, end of stored samples
  logic [PtrW-1:0] wp_q, rp_q, sp_q, vec_start_q, vec_end_q, left_q;
  logic [1:0] vec_idx_q;
  logic [PtrW-1:0] avail, needed, vec_left, final_end, fill_limit;
  logic [BankCountW-1:0] bank_count_q, bank_count_d;

  assign avail = sp_q - rp_q;
  assign final_end = PtrW'(base_q) + word_total;
  assign needed = final_end - wp_q;

  // a vector with another after it fills whole chunks and only when no sample is stored, so the
  // next vector starts on a fresh chunk by dropping every stored sample
  assign chunk_hold = chunk_q && ((3'(vec_idx_q) + 3'd1) < 3'(vectors_q));

  // a block is appended only while it stays inside the spare slots after the last vector
  assign fill_limit = final_end + PtrW'(SpareCoefs - BlockSamples);
  assign vec_left = vec_end_q - wp_q;

  // bank size
  always_comb begin
    bank_count_d = BankCountW'(BankSize);
    if (word_mode_q) begin
      if (left_q < PtrW'(bank_count_d)) bank_count_d = BankCountW'(left_q);
    end else begin
      if (vec_left < PtrW'(bank_count_d)) bank_count_d = BankCountW'(vec_left);
      if (avail < PtrW'(bank_count_d)) bank_count_d = BankCountW'(avail);
    end
  end

  // bank of candidates, one register set per share
  logic [CoefW-1:0] bank0_q[BankSize];
  logic [CoefW-1:0] bank1_q[BankSize];
  logic [PtrW-1:0] step_q;
  logic capture_q;
  logic [BankIdxW-1:0] capture_idx_q;
  logic [BankSize-1:0] accept_q;
  logic [4:0] settle_q;

  // comparand of the pass, one cycle after its read
  logic cmp_valid_q, cmp_from_ram_q, cmp_index_q;
  logic [BankIdxW-1:0] cmp_bank_q;
  logic [PtrW-1:0] pass_ram, pass_members, pass_total, bank_top;
  logic pass_more, pass_issue, pass_ram_read, pass_index, port_free, load_read;

  // word mode pass: ram words above the bank, members, then member indices
  assign bank_top = left_q - PtrW'(1);
  assign pass_ram = word_mode_q ? PtrW'(weight_q) - left_q : wp_q - vec_start_q;
  assign pass_members = pass_ram + PtrW'(bank_count_q) - PtrW'(1);
  assign pass_total = word_mode_q ? pass_members + PtrW'(bank_count_q) - PtrW'(1) : pass_members;

  // a fresh sample takes the ram port first and holds the check for that cycle
  assign port_free = !store;
  assign pass_more = (state_q == StPass) && (step_q < pass_total);
  assign pass_issue = pass_more && port_free;
  assign pass_ram_read = pass_issue && (step_q < pass_ram);
  assign pass_index = pass_issue && (step_q >= pass_members);

  // word mode passes its last bank - 1 index compares after the last word that enters the
  // running or, and waits that much less
  logic [4:0] settle_last;

  assign settle_last = word_mode_q ? 5'(SettleCycles + 1) - 5'(bank_count_q) : 5'(SettleCycles);

  // state machine
  logic done_q;
  logic vect_last;
  logic [WordCountW-1:0] vect_count_q;
  logic word_vector_done, word_vector_stored, chain_done;
  logic [BankIdxW-1:0] chain_source_q;
  logic [1:0] chain_phase_q;

  assign vect_last = (vect_count_q == seq_all_param_i.m - WordCountW'(1));
  assign word_vector_done = (left_q == '0);
  assign word_vector_stored = (sp_q >= vec_start_q + PtrW'(weight_q));
  assign chain_done = (PtrW'(chain_source_q) + PtrW'(1) >= PtrW'(bank_count_q));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:
      if (start) begin
        if (seq_samp_cmd_i.mode == SampVect) state_d = StVect;
        else if (seq_samp_cmd_i.mode == SampFixedWeightRej) state_d = StFill;
        else if (seq_samp_cmd_i.mode == SampFixedWeight) state_d = StPlan;
      end
      StVect:   if (vect_take && vect_last) state_d = StDone;
      StFill:   if (!block_open && (byte_count < BufferCountW'(SampleBytes))) state_d = StDrain;
      StDrain:  if (inflight_q == '0) state_d = StPlan;
      StPlan:
      if (word_mode_q) begin
        if (word_vector_done && (2'(vec_idx_q + 2'd1) >= vectors_q)) state_d = StDone;
        else if (!word_vector_done && word_vector_stored) state_d = StLoad;
      end else begin
        if (wp_q == final_end) state_d = StDone;
        else if (wp_q == vec_end_q) state_d = StPlan;
        else if (chunk_hold) state_d = (avail == '0) ? StFill : StLoad;
        else if ((avail < needed) && (sp_q <= fill_limit)) state_d = StFill;
        else if (avail == '0) state_d = StFill;
        else state_d = StLoad;
      end
      StLoad:   if (load_read && step_q == PtrW'(bank_count_q) - PtrW'(1)) state_d = StPass;
      StPass:   if (!pass_more) state_d = StSettle;
      StSettle: if (settle_q == settle_last) state_d = StDecide;
      StDecide: state_d = word_mode_q ? StChain : StWrite;
      StChain:  if (chain_done) state_d = StSelect;
      StSelect: if (settle_q == 5'(SelectLatency - 1)) state_d = StWrite;
      StWrite:  if (port_free && step_q == PtrW'(bank_count_q) - PtrW'(1)) state_d = StPlan;
      StDone:   state_d = StIdle;
      default:  state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= StIdle;
    else if (ctrl_en) state_q <= samp_clear ? StIdle : state_d;
  end

  // counters and pointers
  logic write_slot, chain_update, chain_write;

  // word mode writes a member back as soon as its flag is final, while the chain goes on below it
  assign chain_write = (state_q == StChain) && port_free && (step_q < PtrW'(bank_count_q)) &&
      ((step_q < PtrW'(chain_source_q)) ||
       ((step_q == PtrW'(chain_source_q)) && (chain_phase_q != '0)));
  assign write_slot = ((state_q == StWrite) && port_free &&
      (word_mode_q || accept_q[step_q[BankIdxW-1:0]])) || chain_write;
  assign chain_update = (state_q == StChain) && !chain_done &&
      (chain_phase_q == 2'(ChainStepCycles - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_q <= '0;
      rp_q <= '0;
      sp_q <= '0;
      vec_start_q <= '0;
      vec_end_q <= '0;
      left_q <= '0;
      vec_idx_q <= '0;
      block_words_q <= '0;
      bank_count_q <= '0;
      step_q <= '0;
      settle_q <= '0;
      vect_count_q <= '0;
      extract_count_q <= '0;
      word_count_q <= '0;
      chain_source_q <= '0;
      chain_phase_q <= '0;
      run_left_q <= '0;
    end else if (ctrl_en) begin
      if (samp_clear) begin
        wp_q <= '0;
        rp_q <= '0;
        sp_q <= '0;
        vec_start_q <= '0;
        vec_end_q <= '0;
        left_q <= '0;
        vec_idx_q <= '0;
        block_words_q <= '0;
        bank_count_q <= '0;
        step_q <= '0;
        settle_q <= '0;
        vect_count_q <= '0;
        extract_count_q <= '0;
        word_count_q <= '0;
        chain_source_q <= '0;
        chain_phase_q <= '0;
        run_left_q <= '0;
      end else begin
        unique case (state_q)
          StIdle: begin
            wp_q <= PtrW'(seq_samp_cmd_i.base);
            rp_q <= PtrW'(seq_samp_cmd_i.base);
            sp_q <= PtrW'(seq_samp_cmd_i.base);
            vec_start_q <= PtrW'(seq_samp_cmd_i.base);
            vec_end_q <= PtrW'(seq_samp_cmd_i.base) + PtrW'(seq_samp_cmd_i.weight);
            left_q <= PtrW'(seq_samp_cmd_i.weight);
            vec_idx_q <= '0;
            block_words_q <= '0;
            vect_count_q <= '0;
            extract_count_q <= '0;
            word_count_q <= '0;
            run_left_q <= seq_samp_cmd_i.weight;
          end
          StVect:   if (vect_take) vect_count_q <= vect_count_q + WordCountW'(1);
          StFill:   if (take_word) block_words_q <= block_words_q + BlockCountW'(1);
          StDrain:  if (store) sp_q <= sp_q + PtrW'(1);
          StPlan: begin
            step_q <= '0;
            bank_count_q <= bank_count_d;
            block_words_q <= '0;
            chain_source_q <= '0;
            chain_phase_q <= '0;
            if (word_mode_q) begin
              if (word_vector_done && state_d == StPlan) begin
                vec_idx_q <= vec_idx_q + 2'd1;
                vec_start_q <= vec_start_q + PtrW'(weight_q);
                left_q <= PtrW'(weight_q);
              end
            end else if (wp_q == vec_end_q && wp_q != final_end) begin
              vec_idx_q   <= vec_idx_q + 2'd1;
              vec_start_q <= wp_q;
              vec_end_q   <= wp_q + PtrW'(weight_q);
              if (chunk_q) begin
                rp_q <= wp_q;
                sp_q <= wp_q;
              end
            end else if (chunk_hold ? (avail == '0)
                : !((avail < needed) && (sp_q <= fill_limit)) && (avail == '0)) begin
              // every stored sample is used up, so the next block lands at the first open slot
              rp_q <= wp_q;
              sp_q <= wp_q;
            end
          end
          StLoad:   if (load_read) step_q <= (state_d == StPass) ? '0 : step_q + PtrW'(1);
          StPass: begin
            if (pass_issue) step_q <= step_q + PtrW'(1);
            else if (!pass_more) step_q <= '0;
          end
          StSettle: settle_q <= (state_d == StDecide) ? '0 : settle_q + 5'd1;
          StChain: begin
            if (chain_write) step_q <= step_q + PtrW'(1);
            if (chain_update) begin
              chain_phase_q  <= '0;
              chain_source_q <= chain_source_q + BankIdxW'(1);
            end else if (!chain_done) begin
              chain_phase_q <= chain_phase_q + 2'd1;
            end
          end
          StSelect: settle_q <= (state_d == StWrite) ? '0 : settle_q + 5'd1;
          StWrite: begin
            if (port_free) step_q <= step_q + PtrW'(1);
            if (write_slot && !word_mode_q) wp_q <= wp_q + PtrW'(1);
            if (state_d == StPlan && word_mode_q) left_q <= left_q - PtrW'(bank_count_q);
            if (state_d == StPlan && !word_mode_q) rp_q <= rp_q + PtrW'(bank_count_q);
          end
          default:  ;
        endcase
        if ((state_q == StFill || word_mode_q) && store) sp_q <= sp_q + PtrW'(1);
        if (word_mode_q && take_word) word_count_q <= word_count_q + PtrW'(1);
        if (word_mode_q && extract) extract_count_q <= extract_count_q + PtrW'(1);
        if (extract) run_left_q <= run_last ? weight_q : run_left_q - 8'd1;
      end
    end
  end

  // bank loads land one cycle after their reads
  assign load_read = (state_q == StLoad) && port_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
      capture_idx_q <= '0;
    end else if (ctrl_en) begin
      capture_q <= !samp_clear && load_read;
      capture_idx_q <= samp_clear ? '0 : step_q[BankIdxW-1:0];
    end
  end

  for (genvar k = 0; k < BankSize; k++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank0_q[k] <= '0;
        bank1_q[k] <= '0;
      end else if (samp_clear || (ctrl_en && capture_q && capture_idx_q == BankIdxW'(k))) begin
        bank0_q[k] <= samp_clear ? '0 : coef0_samp_rdata_i;
        bank1_q[k] <= samp_clear ? '0 : coef1_samp_rdata_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_from_ram_q <= 1'b0;
      cmp_index_q <= 1'b0;
      cmp_bank_q <= '0;
    end else if (ctrl_en) begin
      cmp_valid_q <= !samp_clear && pass_issue;
      cmp_from_ram_q <= !samp_clear && pass_ram_read;
      cmp_index_q <= !samp_clear && pass_index;
      cmp_bank_q <= samp_clear ? '0 : pass_index ? BankIdxW'(step_q - pass_members)
          : BankIdxW'(step_q - pass_ram);
    end
  end

  // masked compares against every final value of the vector and the bank members before
  logic [CoefW-1:0] word0, word1, member_index;
  logic [BankSize-1:0] seen0, seen1, equal0, equal1;
  logic match_restart;

  assign member_index = CoefW'(bank_top - PtrW'(cmp_bank_q));

  always_comb begin
    word0 = bank0_q[cmp_bank_q];
    word1 = bank1_q[cmp_bank_q];
    if (cmp_from_ram_q) begin
      word0 = coef0_samp_rdata_i;
      word1 = coef1_samp_rdata_i;
    end else if (cmp_index_q) begin
      word0 = member_index;
      word1 = '0;
    end
  end

  assign match_restart = (state_q == StLoad);

  logic [BankSize-1:0] live_mask, later_mask;

  assign live_mask  = ~({BankSize{1'b1}} << bank_count_q);
  assign later_mask = {BankSize{1'b1}} << ((BankIdxW + 1)'(cmp_bank_q) + (BankIdxW + 1)'(1));

  for (genvar k = 0; k < BankSize; k++) begin : g_match
    logic word_valid;

    assign word_valid = cmp_valid_q && live_mask[k] && (cmp_from_ram_q || later_mask[k]);

    dpk_samp_match #(
        .Width(CoefW)
    ) u_match (
        .clk_i,
        .rst_ni,
        .en_i        (match_en),
        .clear_i     (samp_clear),
        .restart_i   (match_restart),
        .word_valid_i(word_valid),
        .accumulate_i(!cmp_index_q),
        .cand0_i     (bank0_q[k]),
        .cand1_i     (bank1_q[k]),
        .word0_i     (word0),
        .word1_i     (word1),
        .rand_i      (prng_samp_rand_i[SampRandMatchLsb+k*MatchRandW+:MatchRandW]),
        .seen0_o     (seen0[k]),
        .seen1_o     (seen1[k]),
        .equal0_o    (equal0[k]),
        .equal1_o    (equal1[k])
    );
  end

  // the accept bits are the only opened result of the duplicate check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) accept_q <= '0;
    else if (samp_clear || (ctrl_en && state_q == StDecide && !word_mode_q))
      accept_q <= samp_clear ? '0 : ~(seen0 ^ seen1);
  end

  // replaced-member chain and final select
  logic [CoefW-1:0] member_indices[BankSize];
  logic [CoefW-1:0] final0[BankSize];
  logic [CoefW-1:0] final1[BankSize];

  for (genvar k = 0; k < BankSize; k++) begin : g_member_index
    assign member_indices[k] = CoefW'(bank_top - PtrW'(k));
  end

  dpk_samp_resolve u_resolve (
      .clk_i,
      .rst_ni,
      .en_i         (match_en),
      .clear_i      (samp_clear),
      .load_i       (ctrl_en && state_q == StDecide),
      .update_i     (chain_update),
      .source_i     (chain_source_q),
      .next_i       (chain_update),
      .hit_tag_i    (cmp_valid_q && cmp_index_q),
      .hit_source_i (cmp_bank_q),
      .seen0_i      (seen0),
      .seen1_i      (seen1),
      .equal0_i     (equal0),
      .equal1_i     (equal1),
      .cand0_i      (bank0_q),
      .cand1_i      (bank1_q),
      .index_i      (member_indices),
      .chain_rand_i (chain_rand),
      .select_rand_i(prng_samp_rand_i[SampRandSelectLsb+:SelectRandW]),
      .final0_o     (final0),
      .final1_o     (final1)
  );

  // coefficient ram requests
  logic ram_read, ram_write;
  logic [PtrW-1:0] ram_addr, member_addr;
  logic [CoefW-1:0] ram_wdata0, ram_wdata1;

  assign member_addr = vec_start_q + bank_top - step_q;

  always_comb begin
    ram_read   = 1'b0;
    ram_write  = 1'b0;
    ram_addr   = '0;
    ram_wdata0 = '0;
    ram_wdata1 = '0;
    if (store) begin
      ram_write  = 1'b1;
      ram_addr   = sp_q;
      ram_wdata0 = word_mode_q ? support0 : conv_samp_red0_i.index;
      ram_wdata1 = word_mode_q ? support1 : conv_samp_red1_i.index;
    end else if (ctrl_en && load_read) begin
      ram_read = 1'b1;
      ram_addr = word_mode_q ? member_addr : rp_q + step_q;
    end else if (ctrl_en && pass_ram_read) begin
      ram_read = 1'b1;
      ram_addr = word_mode_q ? vec_start_q + left_q + step_q : vec_start_q + step_q;
    end else if (ctrl_en && write_slot && word_mode_q) begin
      ram_write  = 1'b1;
      ram_addr   = member_addr;
      ram_wdata0 = final0[step_q[BankIdxW-1:0]];
      ram_wdata1 = final1[step_q[BankIdxW-1:0]];
    end else if (ctrl_en && write_slot) begin
      ram_write  = 1'b1;
      ram_addr   = wp_q;
      ram_wdata0 = bank0_q[step_q[BankIdxW-1:0]];
      ram_wdata1 = bank1_q[step_q[BankIdxW-1:0]];
    end
  end

  assign samp_coef0_req_o = '{
          cs: ram_read || ram_write,
          we: ram_write,
          addr: CoefAddrW'(ram_addr),
          wdata: ram_wdata0
      };
  assign samp_coef1_req_o = '{
          cs: ram_read || ram_write,
          we: ram_write,
          addr: CoefAddrW'(ram_addr),
          wdata: ram_wdata1
      };

  // dense vector writes
  logic [WordW-1:0] tail_mask;

  assign tail_mask = (seq_all_param_i.n_tail == '0) ? '1 : ~({WordW{1'b1}} << seq_all_param_i.n_tail);
  assign samp_dense_req_o = '{
          cs: vect_take,
          we: vect_take,
          addr: vect_take ? DenseAddrW'(vect_count_q) : '0,
          wdata: vect_take ? keccak_samp_strm0_i.data & (vect_last ? tail_mask : '1) : '0
      };

  // done after the last write has landed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_q <= 1'b0;
    else if (seq_samp_en_i) done_q <= !seq_samp_clear_i && (state_q == StDone);
  end

  assign samp_seq_done_o = done_q;

  logic unused_inputs;
  logic unused_addr;

  assign unused_addr = ram_addr[PtrW-1];

  assign unused_inputs = ^{prng_samp_rand_i[RandSampW-1:SampRandUsedW], keccak_samp_strm0_i.last,
                           keccak_samp_strm0_i.strb, keccak_samp_strm1_i.valid,
                           keccak_samp_strm1_i.last, keccak_samp_strm1_i.strb, seq_all_param_i};

endmodule
