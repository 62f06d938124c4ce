module dpk_host_job
  import dpk_pkg::*;
  import dpk_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          [NumCtx-1:0] regs_job_eligible_i,
    input logic          [NumCtx-1:0] regs_job_abort_i,
    input dpk_host_ctx_t              regs_job_view_i,
    input logic                       regs_job_alarm_i,
    input logic          [NumCtx-1:0] regs_job_ka_enable_i,
    input logic                       sync_job_alarm_i,

    output dpk_host_event_t            job_regs_event_o,
    output logic                       job_regs_busy_o,
    output logic                       job_regs_run_o,
    output logic            [CtxW-1:0] job_regs_ctx_o,

    output logic               host_dma_cmd_valid_o,
    output dpk_dma_cmd_t       host_dma_cmd_o,
    input  logic               dma_host_cmd_ready_i,
    input  logic               dma_host_done_i,
    input  logic         [1:0] dma_host_err_i,
    input  dpk_strm_t          dma_host_strm_i,
    output logic               host_dma_ready_o,
    output dpk_strm_t          host_dma_strm_o,
    input  logic               dma_host_ready_i,
    output dpk_window_t        host_dma_window_o,
    output logic               host_dma_owner_o,

    output logic                   host_seq_start_o,
    output dpk_desc_t              host_seq_desc_o,
    output dpk_param_t             host_seq_param_o,
    output logic        [CtxW-1:0] host_seq_ctx_o,
    output logic                   host_seq_abort_o,
    input  logic                   seq_host_done_i,
    input  dpk_status_e            seq_host_status_i,
    input  logic                   seq_host_ready_i,
    input  logic                   key_job_bad_i
);

  localparam int unsigned AddrWords = DescWordSupp;
  localparam int unsigned DescShift = $clog2(DescBytes);
  localparam int unsigned CplShift = $clog2(CplBytes);

  dpk_host_job_e state_q, state_d;
  logic [CtxW-1:0] ctx_q;
  logic active;

  assign active = state_q != JobIdle;

  // round robin from the context after the last one admitted
  logic [NumCtx-1:0] eligible, upper_mask, upper;
  logic [CtxW-1:0] grant;
  logic grant_valid, admit;

  function automatic logic [CtxW-1:0] first_set(input logic [NumCtx-1:0] bits);
    logic [CtxW-1:0] index;
    index = '0;
    for (int c = NumCtx - 1; c >= 0; c--) if (bits[c]) index = CtxW'(c);
    return index;
  endfunction

  always_comb begin
    for (int c = 0; c < NumCtx; c++) upper_mask[c] = CtxW'(c) > ctx_q;
  end

  assign eligible = regs_job_eligible_i;
  assign upper = eligible & upper_mask;
  assign grant = (upper != '0) ? first_set(upper) : first_set(eligible);
  assign grant_valid = eligible != '0;

  // admission looks at the sequencer's ready a cycle late, the start checks it again
  logic seq_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seq_ready_q <= 1'b0;
    else if (seq_ready_q != seq_host_ready_i) seq_ready_q <= seq_host_ready_i;
  end

  assign admit = (state_q == JobIdle) && grant_valid && seq_ready_q && !regs_job_alarm_i &&
      !sync_job_alarm_i;

  // the job's context is also where the next search starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ctx_q <= CtxW'(NumCtx - 1);
    else if (admit) ctx_q <= grant;
  end

  // abort and alarm seen during the job
  logic abort_now, alarm_now, abort_seen_q, alarm_seen_q, abort_any, alarm_any;

  assign abort_now = active && regs_job_abort_i[ctx_q];
  assign alarm_now = active && sync_job_alarm_i;
  assign abort_any = abort_now || abort_seen_q;
  assign alarm_any = alarm_now || alarm_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) abort_seen_q <= 1'b0;
    else if (admit || abort_now) abort_seen_q <= !admit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alarm_seen_q <= 1'b0;
    else if (admit || alarm_now) alarm_seen_q <= !admit;
  end

  // snapshot of the context at admission, slot addresses a cycle later
  logic [AxiAddrW-1:0] desc_base_q, cpl_base_q, win_base_q, win_end_q;
  logic [RingIdxW-1:0] desc_index_q, cpl_index_q;
  logic [SlotAddrW-1:0] desc_slot_q, cpl_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_base_q <= '0;
      cpl_base_q <= '0;
      win_base_q <= '0;
      win_end_q <= '0;
      desc_index_q <= '0;
      cpl_index_q <= '0;
    end else if (state_q == JobSnap) begin
      desc_base_q <= regs_job_view_i.desc_base;
      cpl_base_q <= regs_job_view_i.cpl_base;
      win_base_q <= regs_job_view_i.win_base;
      win_end_q <= regs_job_view_i.win_end;
      desc_index_q <= regs_job_view_i.desc_head;
      cpl_index_q <= regs_job_view_i.cpl_tail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_slot_q <= '0;
      cpl_slot_q  <= '0;
    end else if (state_q == JobSlot) begin
      desc_slot_q <= SlotAddrW'(desc_base_q) + (SlotAddrW'(desc_index_q) << DescShift);
      cpl_slot_q  <= SlotAddrW'(cpl_base_q) + (SlotAddrW'(cpl_index_q) << CplShift);
    end
  end

  logic desc_slot_ok, cpl_slot_ok, ring_ok, unused_view;

  assign unused_view = ^{regs_job_view_i.desc_size, regs_job_view_i.desc_tail,
                         regs_job_view_i.cpl_size, regs_job_view_i.cpl_head,
                         regs_job_view_i.enable, regs_job_view_i.abort_req, regs_job_view_i.irq_en,
                         regs_job_view_i.fault, regs_job_view_i.last_status, regs_job_view_i.irq};

  assign desc_slot_ok = in_window(desc_slot_q, ByteLenW'(DescBytes), win_base_q, win_end_q);
  assign cpl_slot_ok = in_window(cpl_slot_q, ByteLenW'(CplBytes), win_base_q, win_end_q);
  assign ring_ok = desc_slot_ok && cpl_slot_ok;

  // dma command tracking
  logic cmd_take, done_q, word_take, read_state;
  logic [1:0] err_q;
  logic [WordCountBits-1:0] words_q;

  assign cmd_take = host_dma_cmd_valid_o && dma_host_cmd_ready_i;
  assign read_state = (state_q == JobDescRead) || (state_q == JobParamRead);
  assign word_take = read_state && dma_host_strm_i.valid && host_dma_ready_o &&
      (words_q != WordCountBits'(DescWords));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      err_q  <= '0;
    end else if (cmd_take || dma_host_done_i) begin
      done_q <= !cmd_take;
      err_q  <= cmd_take ? 2'b00 : dma_host_err_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) words_q <= '0;
    else if (cmd_take || word_take) words_q <= cmd_take ? '0 : words_q + 1'b1;
  end

  // reads are counted in words, so last and strobes are not needed
  logic read_end, desc_whole, unused_strm;

  assign unused_strm = ^{dma_host_strm_i.last, dma_host_strm_i.strb};

  // read words pass a register before they fan out to the descriptor and parameter fields
  logic word_valid_q, word_desc_q;
  logic [3:0] word_index;
  logic [WordW-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_desc_q  <= 1'b0;
      word_index   <= '0;
    end else if (word_take || word_valid_q) begin
      word_valid_q <= word_take;
      word_desc_q  <= state_q == JobDescRead;
      word_index   <= words_q[3:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) word_q <= '0;
    else if (word_take) word_q <= dma_host_strm_i.data;
  end

  assign read_end = done_q && !word_valid_q &&
      ((err_q != '0) || (words_q == WordCountBits'(DescWords)));
  assign desc_whole = words_q == WordCountBits'(DescWords);

  // descriptor words
  logic [WordW-1:0] desc_head_q;
  logic [AddrWords-1:0][AxiAddrW-1:0] desc_addr_q;
  logic desc_upper_q, desc_tail_q, desc_word_take;

  assign desc_word_take = word_valid_q && word_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) desc_head_q <= '0;
    else if (desc_word_take && word_index == 4'd0) desc_head_q <= word_q;
  end

  for (genvar w = 1; w <= AddrWords; w++) begin : gen_desc_addr
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) desc_addr_q[w-1] <= '0;
      else if (desc_word_take && word_index == 4'(w)) desc_addr_q[w-1] <= word_q[AxiAddrW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_upper_q <= 1'b0;
      desc_tail_q  <= 1'b0;
    end else if (desc_word_take) begin
      desc_upper_q <= (word_index == 4'd0) ? 1'b0 :
          desc_upper_q || (word_index <= 4'(AddrWords) && word_q[WordW-1:32] != '0);
      desc_tail_q <= (word_index == 4'd0) ? 1'b0 :
          desc_tail_q || (word_index > 4'(AddrWords) && word_q != '0);
    end
  end

  // descriptor checks
  logic [7:0] opcode, flags;
  logic key_flags, supplied, supplied_bad, desc_bad, desc_misaligned, param_window_ok;

  assign opcode = desc_head_q[DescOpcodeLsb+:8];
  assign flags = desc_head_q[DescFlagsLsb+:8];
  assign key_flags = flags[FlagKeyMem] || flags[FlagKeyPort];
  assign supplied = flags[FlagSupplied];

  // KA_CTRL is read live in the check state, so a write that lands during the fetch counts
  assign supplied_bad = supplied && ((opcode == OpDecaps) || !regs_job_ka_enable_i[ctx_q]);

  always_comb begin
    desc_misaligned = 1'b0;
    for (int w = 0; w < AddrWords; w++) desc_misaligned |= desc_addr_q[w][2:0] != '0;
  end

  assign desc_bad = (opcode < OpKeygen) || (opcode > OpDecaps) ||
      (flags[FlagLanesLsb+:LaneW] == 2'd3) || (flags[7:6] != '0) || (desc_head_q[31:16] != '0) ||
      desc_upper_q || desc_tail_q || desc_misaligned ||
      ((opcode == OpKeygen) ? key_flags : !key_flags) || supplied_bad;

  assign param_window_ok = in_window(
      SlotAddrW'(desc_addr_q[DescWordParam-1]), ByteLenW'(ParamBytes), win_base_q, win_end_q
  );

  assign host_seq_desc_o = '{
          opcode: dpk_opcode_e'(opcode),
          lanes_log2: flags[FlagLanesLsb+:LaneW],
          hiding: flags[FlagHiding],
          key_mem: flags[FlagKeyMem],
          key_port: flags[FlagKeyPort],
          tag: desc_head_q[DescTagLsb+:TagW],
          param_addr: desc_addr_q[DescWordParam-1],
          ek_addr: desc_addr_q[DescWordEk-1],
          dk0_addr: desc_addr_q[DescWordDk0-1],
          dk1_addr: desc_addr_q[DescWordDk1-1],
          ct_addr: desc_addr_q[DescWordCt-1],
          key0_addr: desc_addr_q[DescWordKey0-1],
          key1_addr: desc_addr_q[DescWordKey1-1],
          supplied: supplied,
          supp_addr: desc_addr_q[DescWordSupp-1]
      };

  // parameter block words
  logic [ParamWords-1:0][WordW-1:0] param_words_q;
  logic param_word_take, param_start, param_done, param_error;

  assign param_word_take = word_valid_q && !word_desc_q;

  for (genvar w = 0; w < ParamWords; w++) begin : gen_param_word
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) param_words_q[w] <= '0;
      else if (param_word_take && word_index == 4'(w)) param_words_q[w] <= word_q;
    end
  end

  assign param_start = (state_q == JobParamRead) && read_end;

  dpk_host_param_check u_param_check (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .job_param_start_i     (param_start),
      .job_param_words_i     (param_words_q),
      .job_param_lanes_log2_i(host_seq_desc_o.lanes_log2),
      .job_param_hiding_i    (host_seq_desc_o.hiding),
      .param_job_done_o      (param_done),
      .param_job_error_o     (param_error),
      .param_job_param_o     (host_seq_param_o)
  );

  // buffer sizes come from the layout. Addresses and window ends are word aligned, so checking the
  // plain size also covers its round-up to whole words.
  logic [ByteLenW-1:0] ek_bytes, dk_bytes, ct_bytes, message_bytes, salt_bytes;

  assign ek_bytes = host_seq_param_o.layout.ek_bytes;
  assign dk_bytes = host_seq_param_o.layout.dk_bytes;
  assign ct_bytes = host_seq_param_o.layout.ct_bytes;
  assign message_bytes = ByteLenW'(host_seq_param_o.k);
  assign salt_bytes = ByteLenW'(host_seq_param_o.layout.salt_bytes);

  // Each buffer's room below the window end is registered while the parameter block is read, so
  // the check in the parameter check state is a 16-bit compare. The room is formed over two cycles,
  // the low half of the address first, because synthesis builds these subtracters as ripple chains
  // and one over a full address took the whole clock period. Room past the largest length
  // saturates, and reach is clear for an address below the window or past its end.
  localparam int unsigned LowAddrW = AxiAddrW / 2;
  localparam int unsigned HighAddrW = AxiAddrW - LowAddrW;

  typedef enum int unsigned {
    BufEk   = 0,
    BufDk0  = 1,
    BufDk1  = 2,
    BufCt   = 3,
    BufKey0 = 4,
    BufKey1 = 5,
    BufSupp = 6
  } dpk_buf_e;
  localparam int unsigned NumBufs = 7;

  logic [NumBufs-1:0][AxiAddrW-1:0] buf_addr;
  logic [NumBufs-1:0][LowAddrW:0] room_low_q;
  logic [NumBufs-1:0] base_low_ok_q;
  logic [NumBufs-1:0][ByteLenW-1:0] buf_room_q;
  logic [NumBufs-1:0] buf_reach_q;
  logic room_en;

  assign buf_addr[BufEk] = host_seq_desc_o.ek_addr;
  assign buf_addr[BufDk0] = host_seq_desc_o.dk0_addr;
  assign buf_addr[BufDk1] = host_seq_desc_o.dk1_addr;
  assign buf_addr[BufCt] = host_seq_desc_o.ct_addr;
  assign buf_addr[BufKey0] = host_seq_desc_o.key0_addr;
  assign buf_addr[BufKey1] = host_seq_desc_o.key1_addr;
  assign buf_addr[BufSupp] = host_seq_desc_o.supp_addr;

  assign room_en = (state_q == JobParamRead) || (state_q == JobParamCheck);

  for (genvar b = 0; b < NumBufs; b++) begin : gen_room
    logic [LowAddrW-1:0] addr_low, end_low, base_low;
    logic [HighAddrW-1:0] addr_high, end_high, base_high;
    logic [HighAddrW:0] room_high;
    logic [AxiAddrW-1:0] room;
    logic base_ok;

    assign {addr_high, addr_low} = buf_addr[b];
    assign {end_high, end_low}   = win_end_q;
    assign {base_high, base_low} = win_base_q;

    // low half and its borrow
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        room_low_q[b]    <= '0;
        base_low_ok_q[b] <= 1'b0;
      end else if (room_en) begin
        room_low_q[b]    <= {1'b0, end_low} - {1'b0, addr_low};
        base_low_ok_q[b] <= addr_low >= base_low;
      end
    end

    // high half
    assign room_high = {1'b0, end_high} - {1'b0, addr_high} -
        (HighAddrW + 1)'(room_low_q[b][LowAddrW]);
    assign room = {room_high[HighAddrW-1:0], room_low_q[b][LowAddrW-1:0]};
    assign base_ok = (addr_high > base_high) || ((addr_high == base_high) && base_low_ok_q[b]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buf_room_q[b]  <= '0;
        buf_reach_q[b] <= 1'b0;
      end else if (room_en) begin
        buf_room_q[b]  <= (room[AxiAddrW-1:ByteLenW] != '0) ? '1 : room[ByteLenW-1:0];
        buf_reach_q[b] <= !room_high[HighAddrW] && base_ok;
      end
    end
  end

  function automatic logic fits(input logic reach, input logic [ByteLenW-1:0] room,
                                input logic [ByteLenW-1:0] bytes);
    return reach && (bytes <= room);
  endfunction

  logic ek_ok, dk0_ok, dk1_ok, ct_ok, key0_ok, key1_ok, supp0_ok, supp1_ok, supp_salt_ok;

  assign ek_ok = fits(buf_reach_q[BufEk], buf_room_q[BufEk], ek_bytes);
  assign dk0_ok = fits(buf_reach_q[BufDk0], buf_room_q[BufDk0], dk_bytes);
  assign dk1_ok = fits(buf_reach_q[BufDk1], buf_room_q[BufDk1], dk_bytes);
  assign ct_ok = fits(buf_reach_q[BufCt], buf_room_q[BufCt], ct_bytes);
  assign key0_ok = fits(buf_reach_q[BufKey0], buf_room_q[BufKey0], ByteLenW'(KeyShareBytes));
  assign key1_ok = fits(buf_reach_q[BufKey1], buf_room_q[BufKey1], ByteLenW'(KeyShareBytes));

  // supplied m shares sit in the dk address words of an encapsulation
  assign supp0_ok = fits(buf_reach_q[BufDk0], buf_room_q[BufDk0], message_bytes);
  assign supp1_ok = fits(buf_reach_q[BufDk1], buf_room_q[BufDk1], message_bytes);
  assign supp_salt_ok = fits(buf_reach_q[BufSupp], buf_room_q[BufSupp], salt_bytes);

  // each window check is registered while the parameter check runs, and the checks are combined
  // per opcode only in the buffer check state, which keeps them off the path into the status
  logic ek_ok_q, dk0_ok_q, dk1_ok_q, ct_ok_q, key_ok_q, supp_ok_q, buffers_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ek_ok_q   <= 1'b0;
      dk0_ok_q  <= 1'b0;
      dk1_ok_q  <= 1'b0;
      ct_ok_q   <= 1'b0;
      key_ok_q  <= 1'b0;
      supp_ok_q <= 1'b0;
    end else if (state_q == JobParamCheck) begin
      ek_ok_q   <= ek_ok;
      dk0_ok_q  <= dk0_ok;
      dk1_ok_q  <= dk1_ok;
      ct_ok_q   <= ct_ok;
      key_ok_q  <= !host_seq_desc_o.key_mem || (key0_ok && key1_ok);
      supp_ok_q <= !supplied || (supp0_ok && supp1_ok && supp_salt_ok);
    end
  end

  // a supplied key generation reads its inputs from the dk buffers, which are checked already
  always_comb begin
    unique case (opcode)
      OpKeygen: buffers_ok = ek_ok_q && dk0_ok_q && dk1_ok_q;
      OpEncaps: buffers_ok = ek_ok_q && ct_ok_q && key_ok_q && supp_ok_q;
      default:  buffers_ok = ek_ok_q && dk0_ok_q && dk1_ok_q && ct_ok_q && key_ok_q;
    endcase
  end

  // job status and next state
  logic cpl_phase;
  dpk_status_e status_q, status_d;
  logic status_en, fetch_event, written_event, fault_event;

  always_comb begin
    state_d = state_q;
    status_d = status_q;
    status_en = 1'b0;
    fetch_event = 1'b0;
    written_event = 1'b0;
    fault_event = 1'b0;
    unique case (state_q)
      JobIdle:   if (admit) state_d = JobSnap;
      JobSnap:   state_d = (abort_any || alarm_any) ? JobSettle : JobSlot;
      JobSlot:   state_d = (abort_any || alarm_any) ? JobSettle : JobRing;
      JobRing: begin
        if (abort_any || alarm_any) begin
          state_d = JobSettle;
        end else if (!ring_ok) begin
          state_d = JobSettle;
          fault_event = 1'b1;
        end else begin
          state_d = JobDescCmd;
        end
      end
      JobDescCmd: begin
        if (abort_any || alarm_any) begin
          state_d = JobSettle;
        end else if (cmd_take) begin
          state_d = JobDescRead;
        end
      end
      JobDescRead: begin
        // The descriptor leaves its ring only once all its beats are in. An alarm before that
        // ends the job without a record, because the drain may have discarded the beats or never
        // requested them on the bus.
        if (alarm_any && !desc_whole) begin
          state_d = JobSettle;
        end else if (read_end || alarm_any) begin
          state_d = JobDescCheck;
          fetch_event = 1'b1;
        end
      end
      JobDescCheck: begin
        status_en = 1'b1;
        state_d   = JobCplWait;
        if (alarm_any) status_d = StAlarm;
        else if (abort_any) status_d = StAbort;
        else if (err_q != '0) status_d = StBus;
        else if (desc_bad) status_d = StDesc;
        else if (!param_window_ok) status_d = StWindow;
        else begin
          status_en = 1'b0;
          state_d   = JobParamCmd;
        end
      end
      JobParamCmd: begin
        if (alarm_any || abort_any) begin
          status_en = 1'b1;
          status_d  = alarm_any ? StAlarm : StAbort;
          state_d   = JobCplWait;
        end else if (cmd_take) begin
          state_d = JobParamRead;
        end
      end
      JobParamRead: begin
        if (alarm_any) begin
          status_en = 1'b1;
          status_d  = StAlarm;
          state_d   = JobCplWait;
        end else if (read_end) begin
          state_d = JobParamCheck;
        end
      end
      JobParamCheck: begin
        if (param_done) begin
          status_en = 1'b1;
          state_d   = JobCplWait;
          if (alarm_any) status_d = StAlarm;
          else if (abort_any) status_d = StAbort;
          else if (err_q[1]) status_d = StWindow;
          else if (err_q[0]) status_d = StBus;
          else if (param_error) status_d = StParam;
          else begin
            status_en = 1'b0;
            state_d   = JobBufCheck;
          end
        end
      end
      JobBufCheck: begin
        status_en = 1'b1;
        state_d   = JobCplWait;
        if (alarm_any) status_d = StAlarm;
        else if (abort_any) status_d = StAbort;
        else if (!buffers_ok) status_d = StWindow;
        else begin
          status_en = 1'b0;
          state_d   = JobStart;
        end
      end
      JobStart: begin
        if (alarm_any || abort_any) begin
          status_en = 1'b1;
          status_d  = alarm_any ? StAlarm : StAbort;
          state_d   = JobCplWait;
        end else if (seq_host_ready_i) begin
          state_d = JobRun;
        end
      end
      JobRun: begin
        if (seq_host_done_i) begin
          status_en = 1'b1;
          status_d  = alarm_any ? StAlarm
              : ((seq_host_status_i == StOk) && key_job_bad_i) ? StKey : seq_host_status_i;
          state_d = JobCplWait;
        end
      end
      JobCplWait: begin
        if (!sync_job_alarm_i) begin
          state_d   = JobCplCmd;
          status_en = alarm_seen_q;
          status_d  = StAlarm;
        end
      end
      JobCplCmd: begin
        if (sync_job_alarm_i) begin
          status_en = 1'b1;
          status_d  = StAlarm;
          state_d   = JobCplWait;
        end else if (cmd_take) begin
          state_d = JobCplData;
        end
      end
      JobCplData: begin
        if (sync_job_alarm_i) begin
          status_en = 1'b1;
          status_d  = StAlarm;
          state_d   = JobCplWait;
        end else if (dma_host_ready_i && host_dma_strm_o.last) begin
          state_d = JobCplDone;
        end
      end
      JobCplDone: begin
        if (done_q) begin
          state_d = JobSettle;
          fault_event = err_q != '0;
          written_event = err_q == '0;
        end else if (sync_job_alarm_i) begin
          status_en = 1'b1;
          status_d  = StAlarm;
          state_d   = JobCplWait;
        end
      end
      JobSettle: state_d = JobIdle;
      default:   state_d = JobIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= JobIdle;
    else if (state_d != state_q) state_q <= state_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) status_q <= StOk;
    else if (status_en) status_q <= status_d;
  end

  // cycles from admission until the status is fixed, saturating
  logic [CycleW-1:0] cycles_q;
  logic counting_q, count_stop;

  assign cpl_phase = (state_q == JobCplWait) || (state_q == JobCplCmd) || (state_q == JobCplData) ||
      (state_q == JobCplDone);
  assign count_stop = status_en && !cpl_phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) counting_q <= 1'b0;
    else if (admit || count_stop || state_q == JobSettle) counting_q <= admit;
  end

  // the count runs in two halves and stops one step ahead of the top, so no carry crosses 32 bits
  localparam int unsigned HalfW = CycleW / 2;

  logic [HalfW-1:0] cycles_low_q, cycles_high_q;
  logic count_step, count_top_q, low_full;

  assign count_step = counting_q && !count_top_q;
  assign low_full   = cycles_low_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycles_low_q <= '0;
    else if (admit || count_step) cycles_low_q <= admit ? '0 : cycles_low_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycles_high_q <= '0;
    else if (admit || (count_step && low_full)) cycles_high_q <= admit ? '0 : cycles_high_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_top_q <= 1'b0;
    else if (admit || count_step)
      count_top_q <= !admit && (cycles_high_q == '1) && (cycles_low_q == {{(HalfW - 1) {1'b1}}, 1'b0});
  end

  assign cycles_q = {cycles_high_q, cycles_low_q};

  // completion record, tag and opcode are zero unless the descriptor's first word arrived intact
  logic cpl_word_q, desc_valid_q, supplied_q;
  logic [WordW-1:0] record_head, record_tail;

  // the supplied mark stays for the record whatever ends the job after the descriptor check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) supplied_q <= 1'b0;
    else if (admit || state_q == JobDescCheck)
      supplied_q <= !admit && supplied && !desc_bad && !alarm_any && !abort_any && (err_q == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) desc_valid_q <= 1'b0;
    else if (admit || (desc_word_take && word_index == 4'd0) || (state_q == JobDescRead && read_end))
      desc_valid_q <= !admit && (err_q == '0) && (desc_valid_q || desc_word_take);
  end

  assign record_head = {
    11'b0,
    supplied_q,
    ctx_q,
    desc_valid_q ? opcode : 8'd0,
    status_q,
    desc_valid_q ? desc_head_q[DescTagLsb+:TagW] : 32'd0
  };
  assign record_tail = {16'b0, desc_index_q, cycles_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cpl_word_q <= 1'b0;
    else if (cmd_take || (host_dma_strm_o.valid && dma_host_ready_i))
      cpl_word_q <= !cmd_take && !cpl_word_q;
  end

  always_comb begin
    host_dma_strm_o = '0;
    if (state_q == JobCplData && !sync_job_alarm_i) begin
      host_dma_strm_o.valid = 1'b1;
      host_dma_strm_o.last  = cpl_word_q;
      host_dma_strm_o.strb  = '1;
      host_dma_strm_o.data  = cpl_word_q ? record_tail : record_head;
    end
  end

  // dma command
  always_comb begin
    host_dma_cmd_valid_o = 1'b0;
    host_dma_cmd_o = '0;
    unique case (state_q)
      // an abort or alarm withdraws a request not yet accepted, and the dma drops any it holds
      JobDescCmd: begin
        host_dma_cmd_valid_o = !abort_any && !alarm_any;
        host_dma_cmd_o.addr  = desc_slot_q[AxiAddrW-1:0];
        host_dma_cmd_o.bytes = ByteLenW'(DescBytes);
      end
      JobParamCmd: begin
        host_dma_cmd_valid_o = !abort_any && !alarm_any;
        host_dma_cmd_o.addr  = desc_addr_q[DescWordParam-1];
        host_dma_cmd_o.bytes = ByteLenW'(ParamBytes);
      end
      JobCplCmd: begin
        host_dma_cmd_valid_o = !sync_job_alarm_i;
        host_dma_cmd_o.write = 1'b1;
        host_dma_cmd_o.addr  = cpl_slot_q[AxiAddrW-1:0];
        host_dma_cmd_o.bytes = ByteLenW'(CplBytes);
      end
      default: ;
    endcase
  end

  // the dma is enabled only while the host uses it, so it stays quiet between jobs
  assign host_dma_owner_o = active && (state_q != JobRun);
  assign host_dma_ready_o = host_dma_owner_o;
  assign host_dma_window_o = '{
          check: (state_q == JobParamCmd) || (state_q == JobParamRead) || (state_q == JobRun),
          base: win_base_q,
          limit: win_end_q
      };

  // sequencer
  assign host_seq_start_o = (state_q == JobStart) && !alarm_any && !abort_any && seq_host_ready_i;
  assign host_seq_ctx_o = ctx_q;
  assign host_seq_abort_o = (state_q == JobRun) && abort_now && !seq_host_done_i;

  // register file
  assign job_regs_event_o = '{
          admit: admit,
          desc_fetch: fetch_event,
          cpl_written: written_event,
          ring_fault: fault_event,
          ctx: ctx_q,
          status: status_q
      };
  assign job_regs_busy_o = active;
  // the sequencer clears its RAMs inside the job after an alarm, which the status shows as zeroizing
  assign job_regs_run_o = (state_q == JobRun) && !alarm_any;
  assign job_regs_ctx_o = ctx_q;

endmodule
