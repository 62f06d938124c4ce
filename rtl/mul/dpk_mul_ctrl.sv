module dpk_mul_ctrl
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        seq_mul_en_i,
    input  logic                                        seq_mul_clear_i,
    input  logic                                        seq_mul_start_i,
    input  dpk_mul_cmd_t                                seq_mul_cmd_i,
    input  logic            [         NW-1:0]           ctrl_n_i,
    input  logic            [      LaneW-1:0]           ctrl_lanes_log2_i,
    input  logic                                        ctrl_hiding_i,
    input  logic                                        prng_mul_valid_i,
    input  logic            [RandMulAuxW-1:0]           prng_aux_word_i,
    input  logic                                        prep_ctrl_ready_i,
    input  logic                                        prep_ctrl_aux_busy_i,
    output dpk_mul_cmd_t                                ctrl_prep_cmd_o,
    output logic            [        LaneW:0]           ctrl_prep_lanes_o,
    output logic            [   MaxLanes-1:0]           ctrl_lane_o,
    output logic            [         NW-1:0]           ctrl_n_o,
    output logic            [ WordCountW-1:0]           ctrl_m_o,
    output logic            [       BitW-1:0]           ctrl_gap_o,
    output logic            [         NW-1:0]           ctrl_cand_mask_o,
    output logic                                        ctrl_go_o,
    output logic                                        ctrl_advance_o,
    output logic                                        ctrl_mask_shift_o,
    output logic            [      StepW-1:0]           ctrl_step_o,
    output logic                                        ctrl_load_o,
    output logic                                        ctrl_setup_o,
    output logic                                        ctrl_first_o,
    output logic            [            1:0][PosW-1:0] ctrl_seg_start_o,
    output logic            [            1:0][PosW-1:0] ctrl_wr_start_o,
    output dpk_mul_rd_ctl_t                             ctrl_rd_o,
    output dpk_mul_wr_ctl_t                             ctrl_wr_o,
    output logic                                        ctrl_sweep_end_o,
    output logic                                        ctrl_prep_restart_o,
    output logic                                        ctrl_prep_start_o,
    output logic                                        mul_seq_done_o,
    output logic                                        mul_prng_draw_o,
    output logic                                        mul_prng_want_o,
    output logic                                        mul_prng_boundary_o,
    output logic                                        mul_conv_stall_o
);

  typedef enum logic [2:0] {
    CtrlIdle,
    CtrlWait,
    CtrlLoad,
    CtrlSetup,
    CtrlSweep,
    CtrlBound,
    CtrlDone
  } ctrl_state_e;

  ctrl_state_e state_q, state_d;

  dpk_mul_cmd_t cmd_q;
  logic [NW-1:0] n_q;
  logic [WordCountW-1:0] m_q;
  logic [BitW-1:0] gap_q;
  logic [NW-1:0] cand_mask_q;
  logic [StepW-1:0] pos_mask_q;
  logic [LaneW-1:0] lanes_log2_q;
  logic hide_q;
  logic [8:0] chunks_q;
  logic [8:0] chunk_q;
  logic first_q;
  logic kick_q;
  logic [2:0] prime_q;
  logic primed;
  logic prime_en;
  logic draw;
  logic want;
  logic [StepW-1:0] step_q;
  logic job_en;
  logic chunk_en;
  logic kick_en;
  logic step_en;
  logic start;
  logic live;
  logic go;
  logic advance;
  logic sweep_end;
  logic last_chunk;

  logic [NW-1:0] n_in;
  logic [WordCountW-1:0] m_in;
  logic [NW-1:0] smear;
  logic [StepW-1:0] pos_smear;
  logic [LaneW-1:0] lanes_log2_in;
  logic [8:0] chunks_in;

  assign start = seq_mul_start_i && (state_q == CtrlIdle);
  assign live = seq_mul_en_i && (state_q != CtrlIdle);
  assign go = live && prng_mul_valid_i;
  assign last_chunk = (chunk_q + 9'd1 == chunks_q);

  // job constants
  assign n_in = ctrl_n_i;
  assign m_in = words_of_bits(n_in);
  assign lanes_log2_in = (ctrl_lanes_log2_i > LaneW'(2)) ? LaneW'(2) : ctrl_lanes_log2_i;
  assign chunks_in = (9'(seq_mul_cmd_i.weight) + (9'd1 << lanes_log2_in) - 9'd1) >> lanes_log2_in;

  always_comb begin
    smear = n_in - NW'(1);
    for (int s = 1; s < NW; s = s * 2) begin
      smear = smear | (smear >> s);
    end
    pos_smear = StepW'(m_in) - StepW'(1);
    for (int s = 1; s < StepW; s = s * 2) begin
      pos_smear = pos_smear | (pos_smear >> s);
    end
  end

  assign job_en = seq_mul_en_i && (seq_mul_clear_i || start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
      n_q <= '0;
      m_q <= '0;
      gap_q <= '0;
      cand_mask_q <= '0;
      pos_mask_q <= '0;
      lanes_log2_q <= '0;
      hide_q <= 1'b0;
      chunks_q <= '0;
    end else if (job_en) begin
      if (seq_mul_clear_i) begin
        cmd_q <= '0;
        n_q <= '0;
        m_q <= '0;
        gap_q <= '0;
        cand_mask_q <= '0;
        pos_mask_q <= '0;
        lanes_log2_q <= '0;
        hide_q <= 1'b0;
        chunks_q <= '0;
      end else begin
        cmd_q <= seq_mul_cmd_i;
        n_q <= n_in;
        m_q <= m_in;
        gap_q <= BitW'(-n_in);
        cand_mask_q <= smear;
        pos_mask_q <= pos_smear;
        lanes_log2_q <= lanes_log2_in;
        hide_q <= ctrl_hiding_i && (m_in >= WordCountW'(HidingMinM));
        chunks_q <= chunks_in;
      end
    end
  end

  // hiding start and jitter of the next chunk, by rejection from the auxiliary bits
  logic tj_wanted;
  logic tj_take;
  logic tj_ok;
  logic tj_en;
  logic tj_valid_q;
  logic [StepW-1:0] t1_cand;
  logic [JitterW-1:0] jitter_cand;
  logic [PosW-1:0] t1_q;
  logic [StepW-1:0] len_a_q;
  logic aux_free;

  assign aux_free = !prep_ctrl_aux_busy_i;
  assign tj_wanted = (state_q == CtrlWait) || (((state_q == CtrlLoad) || (state_q == CtrlSetup)
                   || (state_q == CtrlSweep) || (state_q == CtrlBound)) && !last_chunk);
  assign t1_cand = prng_aux_word_i[StepW-1:0] & pos_mask_q;
  assign jitter_cand = prng_aux_word_i[StepW+:JitterW];
  assign tj_ok = (t1_cand != '0) && (t1_cand < StepW'(m_q));
  assign tj_take = go && hide_q && aux_free && tj_wanted && !tj_valid_q;
  assign tj_en = seq_mul_en_i && (seq_mul_clear_i || start || (tj_take && tj_ok)
               || (state_q == CtrlLoad));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tj_valid_q <= 1'b0;
      t1_q <= '0;
      len_a_q <= '0;
    end else if (tj_en) begin
      if (seq_mul_clear_i || start || (state_q == CtrlLoad)) begin
        tj_valid_q <= 1'b0;
        t1_q <= '0;
        len_a_q <= '0;
      end else begin
        tj_valid_q <= 1'b1;
        t1_q <= PosW'(t1_cand);
        len_a_q <= (StepW'(m_q) >> 1) + StepW'(jitter_cand);
      end
    end
  end

  // buffer of segment select bits, refilled from the auxiliary bits when nothing else takes them;
  // the pick registered ahead reads the first bit the buffer will hold in the next cycle
  logic [SelBufW-1:0] sel_q;
  logic [SelCountW-1:0] sel_count_q;
  logic [SelBufW-1:0] sel_shifted;
  logic [SelCountW-1:0] sel_count_shifted;
  logic [SelBufW-1:0] sel_load;
  logic [SelCountW-1:0] sel_count_load;
  logic sel_next_first;
  logic sel_refill;
  logic sel_take;
  logic sel_en;
  logic sel_full;

  assign sel_full = (sel_count_q > SelCountW'(SelBufW - RandMulAuxW));
  assign sel_refill = go && hide_q && aux_free && !tj_take && !sel_full && (state_q != CtrlDone);
  assign sel_en = seq_mul_en_i && (seq_mul_clear_i || start || sel_refill || sel_take);
  assign sel_shifted = sel_take ? (sel_q >> 1) : sel_q;
  assign sel_count_shifted = sel_take ? sel_count_q - SelCountW'(1) : sel_count_q;

  always_comb begin
    if (seq_mul_clear_i || start) begin
      sel_load = '0;
      sel_count_load = '0;
    end else if (sel_refill) begin
      sel_load = sel_shifted | (SelBufW'(prng_aux_word_i) << sel_count_shifted);
      sel_count_load = sel_count_shifted + SelCountW'(RandMulAuxW);
    end else begin
      sel_load = sel_shifted;
      sel_count_load = sel_count_shifted;
    end
  end

  assign sel_next_first = sel_en ? sel_load[0] : sel_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
      sel_count_q <= '0;
    end else if (sel_en) begin
      sel_q <= sel_load;
      sel_count_q <= sel_count_load;
    end
  end

  logic hide_ready;

  assign hide_ready = !hide_q || (tj_valid_q && sel_full);

  // chunk sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CtrlIdle:  if (start) state_d = CtrlWait;
      CtrlWait:  if (prep_ctrl_ready_i && primed && hide_ready) state_d = CtrlLoad;
      CtrlLoad:  state_d = CtrlSetup;
      CtrlSetup: state_d = CtrlSweep;
      CtrlSweep: if (sweep_end) state_d = last_chunk ? CtrlDone : CtrlBound;
      CtrlBound: state_d = (prep_ctrl_ready_i && hide_ready) ? CtrlLoad : CtrlWait;
      CtrlDone:  state_d = CtrlIdle;
      default:   state_d = CtrlIdle;
    endcase
    if (seq_mul_clear_i) state_d = CtrlIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CtrlIdle;
    end else if (seq_mul_en_i) begin
      state_q <= state_d;
    end
  end

  assign chunk_en = seq_mul_en_i && (seq_mul_clear_i || start || (state_q == CtrlBound));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
      first_q <= 1'b0;
    end else if (chunk_en) begin
      if (seq_mul_clear_i || start) begin
        chunk_q <= '0;
        first_q <= !seq_mul_clear_i;
      end else begin
        chunk_q <= chunk_q + 9'd1;
        first_q <= 1'b0;
      end
    end
  end

  // the next chunk is prepared from the cycle after its predecessor is loaded
  assign kick_en = seq_mul_en_i && (seq_mul_clear_i || start || kick_q
                 || ((state_q == CtrlLoad) && !last_chunk));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_q <= 1'b0;
    end else if (kick_en) begin
      kick_q <= !seq_mul_clear_i && !kick_q;
    end
  end

  // the mask shift register is filled with words of this job before the first sweep
  assign primed   = (prime_q == 3'(MaskWords));
  assign prime_en = seq_mul_en_i && (seq_mul_clear_i || start || (draw && !primed));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime_q <= '0;
    end else if (prime_en) begin
      prime_q <= (seq_mul_clear_i || start) ? '0 : prime_q + 3'd1;
    end
  end

  // segments of this chunk: A alone from position 0, or A from t1 and B from t2 when hiding
  logic seg_en;
  logic [1:0][PosW-1:0] seg_start_q;
  logic [1:0][StepW-1:0] seg_len_q;
  logic [1:0][StepW-1:0] seg_total_q;
  logic [1:0][1:0][PosW-1:0] cap_pos_q;
  logic [StepW-1:0] t2_sum;
  logic [PosW-1:0] t2;

  assign t2_sum = StepW'(t1_q) + len_a_q;
  assign t2 = (t2_sum >= StepW'(m_q)) ? PosW'(t2_sum - StepW'(m_q)) : PosW'(t2_sum);
  assign seg_en = seq_mul_en_i && (seq_mul_clear_i || (state_q == CtrlLoad)
                || (state_q == CtrlSetup));

  function automatic logic [PosW-1:0] pos_next(input logic [PosW-1:0] pos,
                                               input logic [WordCountW-1:0] m);
    return (StepW'(pos) + StepW'(1) == StepW'(m)) ? '0 : pos + PosW'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_start_q <= '0;
      seg_len_q   <= '0;
      seg_total_q <= '0;
      cap_pos_q   <= '0;
    end else if (seg_en) begin
      if (seq_mul_clear_i) begin
        seg_start_q <= '0;
        seg_len_q   <= '0;
        seg_total_q <= '0;
        cap_pos_q   <= '0;
      end else if (state_q == CtrlLoad) begin
        if (hide_q) begin
          seg_start_q <= {t2, t1_q};
          seg_len_q <= {StepW'(m_q) - len_a_q, len_a_q};
          seg_total_q <= {StepW'(m_q) - len_a_q + StepW'(HeadTokens), len_a_q + StepW'(HeadTokens)};
        end else begin
          seg_start_q <= '0;
          seg_len_q   <= {StepW'(0), StepW'(m_q)};
          seg_total_q <= {StepW'(0), StepW'(m_q) + StepW'(HeadTokens)};
        end
      end else begin
        // each segment's head words are the first two words of the other one
        cap_pos_q[SegA] <= {pos_next(seg_start_q[SegB], m_q), seg_start_q[SegB]};
        cap_pos_q[SegB] <= {pos_next(seg_start_q[SegA], m_q), seg_start_q[SegA]};
      end
    end
  end

  // token issue. A segment issues its reads, then two read-head and two write-head tokens. Head
  // token h of either window takes word h of the other segment, so it waits until the other
  // segment has issued its token h (read window) or h + 2 (write window), unless the other segment
  // has no word h. With d = index - len, in 0..3 for the head tokens, h = d mod 2 and both waits
  // read: the other segment has issued more than d tokens. A segment is eligible when
  //   index < total and (index < len or other_issued > index - len or h >= other_len).
  // The lookahead takes this for one more token of the segment or of the other from three
  // differences of the counters, each compared with 0 or 1.
  localparam int unsigned DiffW = StepW + 2;

  function automatic logic above_0(input logic [DiffW-1:0] v);
    return !v[DiffW-1] && (v != '0);
  endfunction

  function automatic logic above_1(input logic [DiffW-1:0] v);
    return !v[DiffW-1] && (v[DiffW-2:1] != '0);
  endfunction

  logic [1:0][StepW-1:0] issued_q;
  logic [1:0][PosW-1:0] pos_q;
  logic [1:0] seg_left;
  logic [1:0] seg_reads;
  logic both;
  logic issue;
  logic read;
  logic all_issued;
  logic [2:0] drain_q;
  logic sweep_en;
  dpk_mul_tok_t tok;
  dpk_mul_tok_t [SweepDrain:1] tok_q;

  // The eligibility of both segments, the pick and whether each segment's position is the last
  // word are registered one cycle ahead, from the counters as they will be: unchanged, one more
  // token of the segment or one more of the other, or the start of a sweep. They are loaded at the
  // setup and in every enabled sweep cycle, so during a sweep they follow the counters and the
  // select buffer; outside a sweep they are not used.
  logic [1:0] elig_q;
  dpk_mul_seg_e pick_q;
  logic [1:0] pos_last_q;
  logic [1:0] elig_d;
  dpk_mul_seg_e pick_d;
  logic [1:0] pos_last_d;
  logic ahead_en;
  logic [PosW-1:0] last_pos;

  assign last_pos = PosW'(StepW'(m_q) - StepW'(1));

  always_comb begin
    for (int x = 0; x < 2; x++) begin
      logic [StepW-1:0] index;
      logic [StepW-1:0] len;
      logic [StepW-1:0] other_len;
      logic [DiffW-1:0] to_len;
      logic [DiffW-1:0] to_total;
      logic [DiffW-1:0] to_other;
      logic head_odd;
      logic head_free;
      logic head_free_next;
      logic elig_keep;
      logic elig_own;
      logic elig_other;
      logic elig_setup;
      index = issued_q[x];
      len = seg_len_q[x];
      other_len = seg_len_q[1-x];
      // len - index, total - index and other_issued - (index - len)
      to_len = DiffW'(len) - DiffW'(index);
      to_total = DiffW'(seg_total_q[x]) - DiffW'(index);
      to_other = DiffW'(issued_q[1-x]) + DiffW'(len) - DiffW'(index);
      head_odd = index[0] ^ len[0];
      head_free = head_odd ? (other_len <= StepW'(1)) : (other_len == '0);
      head_free_next = head_odd ? (other_len == '0) : (other_len <= StepW'(1));
      elig_keep = above_0(to_total) && (above_0(to_len) || above_0(to_other) || head_free);
      elig_own = above_1(to_total) && (above_1(to_len) || above_1(to_other) || head_free_next);
      elig_other = above_0(to_total) && (above_0(to_len) || !to_other[DiffW-1] || head_free);
      elig_setup = (seg_total_q[x] != '0) && ((len != '0) || (other_len == '0));
      if (seq_mul_en_i && seq_mul_clear_i) begin
        elig_d[x] = 1'b0;
        pos_last_d[x] = 1'b0;
      end else if (seq_mul_en_i && (state_q == CtrlSetup)) begin
        elig_d[x] = elig_setup;
        pos_last_d[x] = (seg_start_q[x] == last_pos);
      end else if (issue && (pick_q == dpk_mul_seg_e'(x))) begin
        elig_d[x] = elig_own;
        pos_last_d[x] = (pos_next(pos_q[x], m_q) == last_pos);
      end else if (issue) begin
        elig_d[x] = elig_other;
        pos_last_d[x] = (pos_q[x] == last_pos);
      end else begin
        elig_d[x] = elig_keep;
        pos_last_d[x] = (pos_q[x] == last_pos);
      end
    end
    pick_d = (elig_d[SegA] && elig_d[SegB]) ? dpk_mul_seg_e'(sel_next_first)
           : elig_d[SegA] ? SegA : SegB;
  end

  assign ahead_en = seq_mul_en_i && (seq_mul_clear_i || (state_q == CtrlSetup)
                                  || (state_q == CtrlSweep));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_q <= '0;
      pick_q <= SegA;
      pos_last_q <= '0;
    end else if (ahead_en) begin
      elig_q <= elig_d;
      pick_q <= pick_d;
      pos_last_q <= pos_last_d;
    end
  end

  always_comb begin
    for (int x = 0; x < 2; x++) begin
      seg_left[x] = (issued_q[x] < seg_total_q[x]);
      seg_reads[x] = (issued_q[x] < seg_len_q[x]);
    end
  end

  assign both = elig_q[SegA] && elig_q[SegB];
  assign all_issued = !seg_left[SegA] && !seg_left[SegB];
  assign advance = go && (state_q == CtrlSweep) && !(both && (sel_count_q == '0));
  // The pick is eligible whenever any segment is. Eligibility implies tokens left and a read
  // implies reads left; both are also taken from the token counters of the picked segment, so
  // the token stream and the reads follow the counters from any register state, as the sweep proof
  // needs, and the registered eligibility decides only the order.
  assign issue = advance && elig_q[pick_q] && seg_left[pick_q];
  assign read = advance && elig_q[pick_q] && seg_reads[pick_q];
  assign sel_take = advance && both;
  assign sweep_end = advance && all_issued && (drain_q == 3'(SweepDrain - 1));

  always_comb begin
    logic [StepW-1:0] index;
    logic [StepW-1:0] len;
    logic [ PosW-1:0] rpos;
    index = issued_q[pick_q];
    len   = seg_len_q[pick_q];
    rpos  = pos_q[pick_q];
    tok   = '0;
    if (issue) begin
      tok.kind = (index < len) ? TokRead : (index < len + StepW'(2)) ? TokRHead : TokWHead;
      tok.seg = pick_q;
      tok.head = index[0] ^ len[0];
      tok.extract = (index >= StepW'(2)) && (index < len + StepW'(2));
      tok.write = (index >= StepW'(4));
      tok.rpos = rpos;
      if (m_q == WordCountW'(1)) begin
        tok.bpos = '0;
      end else if (rpos >= PosW'(2)) begin
        tok.bpos = rpos - PosW'(2);
      end else begin
        tok.bpos = PosW'(StepW'(rpos) + StepW'(m_q) - StepW'(2));
      end
    end
  end

  assign sweep_en = seq_mul_en_i && (seq_mul_clear_i || (state_q == CtrlSetup) || advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      pos_q <= '0;
      drain_q <= '0;
      tok_q <= '0;
    end else if (sweep_en) begin
      if (seq_mul_clear_i) begin
        issued_q <= '0;
        pos_q <= '0;
        drain_q <= '0;
        tok_q <= '0;
      end else if (state_q == CtrlSetup) begin
        issued_q <= '0;
        pos_q <= seg_start_q;
        drain_q <= '0;
        tok_q <= '0;
      end else begin
        if (issue) begin
          issued_q[pick_q] <= issued_q[pick_q] + StepW'(1);
          pos_q[pick_q] <= pos_next(pos_q[pick_q], m_q);
        end
        if (all_issued) drain_q <= drain_q + 3'd1;
        tok_q <= {tok_q[SweepDrain-1:1], tok};
      end
    end
  end

  // sweep step, counted for the checkers
  assign step_en = seq_mul_en_i && (seq_mul_clear_i || (state_q == CtrlSetup) || advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (step_en) begin
      if (seq_mul_clear_i || (state_q == CtrlSetup)) begin
        step_q <= '0;
      end else begin
        step_q <= step_q + StepW'(1);
      end
    end
  end

  // stage controls; the read stage takes the registered pick, so that the read addresses of the
  // branches load from flops. Segment and last position are read only with a read.
  always_comb begin
    ctrl_rd_o = '0;
    ctrl_rd_o.advance = advance;
    ctrl_rd_o.read = read;
    ctrl_rd_o.read_seg = pick_q;
    ctrl_rd_o.read_pos_last = pos_last_q[pick_q];
    ctrl_rd_o.shift = advance && ((tok_q[1].kind == TokRead) || (tok_q[1].kind == TokRHead));
    ctrl_rd_o.shift_seg = tok_q[1].seg;
    ctrl_rd_o.shift_head = (tok_q[1].kind == TokRHead);
    ctrl_rd_o.shift_index = tok_q[1].head;
    for (int x = 0; x < 2; x++) begin
      for (int h = 0; h < 2; h++) begin
        ctrl_rd_o.capture[x][h] = advance && (tok_q[1].kind == TokRead)
                                && (tok_q[1].rpos == cap_pos_q[x][h]) && ((x == 0) || hide_q);
      end
    end
    ctrl_rd_o.insert = advance && tok_q[1].extract;
    ctrl_rd_o.insert_pos = tok_q[1].bpos;
    ctrl_rd_o.extract_seg = tok_q[2].seg;

    ctrl_wr_o = '0;
    ctrl_wr_o.advance = advance;
    ctrl_wr_o.shift = advance && (tok_q[3].extract || (tok_q[3].kind == TokWHead));
    ctrl_wr_o.shift_seg = tok_q[3].seg;
    ctrl_wr_o.shift_head = (tok_q[3].kind == TokWHead);
    ctrl_wr_o.shift_index = tok_q[3].head;
    ctrl_wr_o.shift_partial = (tok_q[3].bpos == last_pos);
    for (int x = 0; x < 2; x++) begin
      for (int h = 0; h < 2; h++) begin
        ctrl_wr_o.capture[x][h] = advance && tok_q[3].extract
                                && (tok_q[3].bpos == cap_pos_q[x][h]) && ((x == 0) || hide_q);
      end
    end
    ctrl_wr_o.extract = advance && tok_q[4].write;
    ctrl_wr_o.extract_seg = tok_q[4].seg;
    ctrl_wr_o.extract_last = (tok_q[4].bpos == '0);
    ctrl_wr_o.write = advance && tok_q[5].write;
  end

  // the write stages start one position after each segment
  logic [1:0][PosW-1:0] wr_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_start_q <= '0;
    end else if (seg_en) begin
      if (seq_mul_clear_i) begin
        wr_start_q <= '0;
      end else if (state_q == CtrlLoad) begin
        wr_start_q[SegA] <= pos_next(hide_q ? t1_q : '0, m_q);
        wr_start_q[SegB] <= hide_q ? pos_next(t2, m_q) : '0;
      end
    end
  end

  assign ctrl_wr_start_o   = wr_start_q;

  assign ctrl_seg_start_o  = seg_start_q;
  assign ctrl_prep_cmd_o   = cmd_q;
  assign ctrl_prep_lanes_o = (LaneW + 1)'(1) << lanes_log2_q;
  for (genvar r = 0; r < MaxLanes; r++) begin : g_lane
    assign ctrl_lane_o[r] = ((LaneW + 1)'(r) < ctrl_prep_lanes_o);
  end
  assign ctrl_n_o = n_q;
  assign ctrl_m_o = m_q;
  assign ctrl_gap_o = gap_q;
  assign ctrl_cand_mask_o = cand_mask_q;
  assign ctrl_go_o = go;
  assign ctrl_advance_o = advance;
  assign ctrl_step_o = step_q;
  assign ctrl_load_o = seq_mul_en_i && (state_q == CtrlLoad);
  assign ctrl_setup_o = seq_mul_en_i && (state_q == CtrlSetup);
  assign ctrl_first_o = first_q;
  assign ctrl_sweep_end_o = sweep_end;
  assign ctrl_prep_restart_o = start;
  assign ctrl_prep_start_o = seq_mul_en_i && kick_q;

  assign mul_seq_done_o = seq_mul_en_i && (state_q == CtrlDone);
  // draw terms without the offer. The select refill loses its exclusion of the hiding draw here,
  // which changes which term is true but not their union.
  assign want = live && (((state_q == CtrlSweep) && !(both && (sel_count_q == '0)))
                      || prep_ctrl_aux_busy_i || ((state_q == CtrlWait) && !primed)
                      || (hide_q && aux_free && tj_wanted && !tj_valid_q)
                      || (hide_q && aux_free && !sel_full && (state_q != CtrlDone)));
  assign draw = advance || (go && (prep_ctrl_aux_busy_i || ((state_q == CtrlWait) && !primed)
                                   || tj_take || sel_refill));
  assign mul_prng_draw_o = draw;
  assign mul_prng_want_o = want;

  // the mask register moves on the first draws of a job and then on advances only, so two
  // advances in a row always take neighbouring words, also across a chunk boundary
  assign ctrl_mask_shift_o = advance || (draw && !primed);
  assign mul_prng_boundary_o = seq_mul_en_i && (state_q == CtrlBound);
  assign mul_conv_stall_o = !(seq_mul_en_i && prng_mul_valid_i);

endmodule
