  // decapsulation steps of the compare, the select and the key delivery
  localparam int unsigned KsStepVPassA = 28;
  localparam int unsigned KsStepVPassB = 29;
  localparam int unsigned KsStepUPassA = 32;
  localparam int unsigned KsStepUPassB = 33;
  localparam int unsigned KsStepSelect = 34;
  localparam int unsigned KsStepZeroize = 35;
  localparam int unsigned KsStepKeyWrite0 = 36;
  localparam int unsigned KsStepKeyWrite1 = 37;
  localparam int unsigned KsStepKeyPort = 38;
  localparam int unsigned KsStepClear = 39;
  localparam int unsigned KsSteps = 64;
  localparam logic [5:0] KsNoStep = 6'd63;

  // step engine states by value
  localparam int unsigned KsStIssue = 3;
  localparam int unsigned KsStWait = 4;
  localparam int unsigned KsStNext = 5;
  localparam int unsigned KsStSeed = 10;
  localparam int unsigned KsStZero = 14;
  localparam int unsigned KsStZeroFlush = 15;

  localparam int unsigned KsReportLimit = 8;
  localparam int unsigned KsStopMargin = 2;
  localparam int unsigned KsAlarmHold = 20;
  localparam int unsigned KsAttempts = 3;

  bit ks_watch = 1'b0;

  function automatic string ks_state_name(input int unsigned value);
    case (value)
      KsStIssue: return "StIssue";
      KsStWait: return "StWait";
      KsStNext: return "StNext";
      KsStSeed: return "StSeed";
      KsStZero: return "StZero";
      KsStZeroFlush: return "StZeroFlush";
      default: return "";
    endcase
  endfunction

  function automatic bit ks_in_step(input int unsigned state);
    return state == KsStIssue || state == KsStWait || state == KsStZero || state == KsStZeroFlush
        || state == KsStNext;
  endfunction

  function automatic string ks_step_name(input int unsigned step);
    case (step)
      KsStepVPassA: return "compare v pass A";
      KsStepVPassB: return "compare v pass B";
      KsStepUPassA: return "compare u pass A";
      KsStepUPassB: return "compare u pass B";
      KsStepSelect: return "key select";
      KsStepZeroize: return "zeroization";
      KsStepKeyWrite0: return "key write share 0";
      KsStepKeyWrite1: return "key write share 1";
      KsStepKeyPort: return "key port";
      KsStepClear: return "final clear";
      KsNoStep: return "no step";
      default: return $sformatf("step %0d", step);
    endcase
  endfunction

  // job fetched last, from its descriptor in memory
  bit ks_job_open = 1'b0;
  bit ks_job_decaps = 1'b0;
  int unsigned ks_job_ctx = 0;
  int unsigned ks_fetches = 0;
  longint unsigned ks_job_key[2];
  longint unsigned ks_job_fetch = 0;
  longint unsigned ks_job_record = 0;
  longint unsigned ks_step_first[KsSteps];
  longint unsigned ks_step_last[KsSteps];
  int unsigned ks_zero_sweep = 0;
  int unsigned ks_key_outside = 0;
  int unsigned ks_write_scans[2];
  int unsigned ks_port_scans = 0;
  bit ks_record_done = 1'b0;
  bit ks_clear_done = 1'b0;

  // running decapsulation step and the words held at dpk_cmp's compare inputs
  logic [5:0] ks_step;
  int unsigned ks_state;
  logic ks_acc_held;
  logic ks_ct_held;
  logic [1:0] ks_held_q = '0;

  always_comb begin
    ks_state = int'(dut.u_seq.state_q);
    ks_step = KsNoStep;
    if (ks_job_decaps && dut.u_seq.stop_q !== 1'b1 && ks_in_step(ks_state))
      ks_step = dut.u_seq.pc_q;
  end

  assign ks_acc_held = dut.acc_cmp_strm0.valid === 1'b1 && dut.cmp_acc_ready !== 1'b1;
  assign ks_ct_held = dut.ct_cmp_strm.valid === 1'b1 && dut.cmp_ct_ready !== 1'b1;

  // events for the cover points
  logic ks_word_taken;
  logic ks_key_word0;
  logic ks_key_word1;
  logic ks_cmp_clear;
  logic ks_cmp_en;
  logic ks_stop_pulse = 1'b0;
  logic ks_stop_cause_alarm = 1'b0;
  logic [5:0] ks_stop_at = KsNoStep;
  logic ks_stop_word_held = 1'b0;

  logic ks_record_key;

  assign ks_word_taken = dut.cmp_acc_ready === 1'b1 && dut.acc_cmp_strm0.valid === 1'b1;
  assign ks_key_word0 = dut.cmp_wr_strm0.valid === 1'b1 && dut.wr_cmp_ready === 1'b1;
  assign ks_key_word1 = dut.cmp_wr_strm1.valid === 1'b1 && dut.wr_cmp_ready === 1'b1;
  assign ks_cmp_clear = dut.seq_all_clear[UnitCmp] === 1'b1;
  assign ks_cmp_en = dut.seq_all_unit_en[UnitCmp] === 1'b1;
  assign ks_record_key = dut.u_host.u_job.job_regs_event_o.cpl_written === 1'b1
      && dut.u_host.u_job.job_regs_event_o.status === StKey;

  int unsigned ks_key_records = 0;

  always @(posedge clk) if (rst_n && ks_record_key) ks_key_records++;

  // the value of every state the tests read, by its name
  bit ks_state_named[16];

  always @(posedge clk) begin
    if (ks_watch && rst_n && ks_state < 16 && !ks_state_named[ks_state]
        && ks_state_name(ks_state) != "") begin
      ks_state_named[ks_state] = 1'b1;
      if (dut.u_seq.state_q.name() != ks_state_name(ks_state))
        fail($sformatf("sequencer state %0d is %s, the tests take it for %s", ks_state,
                       dut.u_seq.state_q.name(), ks_state_name(ks_state)));
    end
  end

  // cycle trace of a job from its descriptor fetch, for aiming stops
  bit ks_tracing = 1'b0;
  logic [5:0] ks_trace_step[$];
  logic [1:0] ks_trace_held[$];

  // stop of the job as the sequencer sees it
  longint unsigned ks_stop_cycle = 0;
  bit ks_stop_alarm = 1'b0;
  logic [5:0] ks_stop_step = KsNoStep;
  logic [1:0] ks_stop_held = '0;
  logic [1:0] ks_stop_held_before = '0;
  bit ks_stop_zeroed = 1'b0;
  // words held and words offered at dpk_cmp's compare inputs from the arrival on
  localparam int unsigned KsAfterStop = 4;
  logic [1:0] ks_after_held[KsAfterStop];
  logic [1:0] ks_after_valid[KsAfterStop];

  // write beats with the burst they belong to, and key port offers
  typedef struct {
    longint unsigned offered;
    longint unsigned taken;
    int unsigned burst;
    int unsigned beat;
    logic [63:0] data;
    logic [7:0] strb;
    logic [5:0] step;
    logic zeroed;
  } ks_wbeat_t;

  typedef struct {
    longint unsigned offered;
    longint unsigned taken;
    logic share;
    logic [255:0] data;
    logic [5:0] step;
    logic zeroed;
  } ks_kbeat_t;

  longint unsigned ks_aw_addr[$];
  longint unsigned ks_b_addr[$];
  ks_wbeat_t ks_wbeats[$];
  ks_kbeat_t ks_kbeats[$];
  ks_wbeat_t ks_w_cur;
  ks_kbeat_t ks_k_cur;
  bit ks_w_open = 1'b0;
  bit ks_w_scanned = 1'b0;
  bit ks_k_open = 1'b0;
  int unsigned ks_w_burst = 0;
  int unsigned ks_w_beat = 0;

  // next job of another context, checked at its fetch and in its StSeed cycle
  bit ks_next_armed = 1'b0;
  bit ks_seed_armed = 1'b0;
  int unsigned ks_next_from = 0;
  int unsigned ks_next_checks = 0;
  int unsigned ks_seed_checks = 0;

  function automatic logic [63:0] ks_dense_word(input int unsigned lane, input int unsigned a);
    int unsigned row;
    row = a % 256;
    case (4 * lane + a / 256)
      0: return dut.g_dense[0].u_dense.g_banked.g_bank[0].u_macro.mem[row];
      1: return dut.g_dense[0].u_dense.g_banked.g_bank[1].u_macro.mem[row];
      2: return dut.g_dense[0].u_dense.g_banked.g_bank[2].u_macro.mem[row];
      3: return dut.g_dense[0].u_dense.g_banked.g_bank[3].u_macro.mem[row];
      4: return dut.g_dense[1].u_dense.g_banked.g_bank[0].u_macro.mem[row];
      5: return dut.g_dense[1].u_dense.g_banked.g_bank[1].u_macro.mem[row];
      6: return dut.g_dense[1].u_dense.g_banked.g_bank[2].u_macro.mem[row];
      7: return dut.g_dense[1].u_dense.g_banked.g_bank[3].u_macro.mem[row];
      8: return dut.g_dense[2].u_dense.g_banked.g_bank[0].u_macro.mem[row];
      9: return dut.g_dense[2].u_dense.g_banked.g_bank[1].u_macro.mem[row];
      10: return dut.g_dense[2].u_dense.g_banked.g_bank[2].u_macro.mem[row];
      11: return dut.g_dense[2].u_dense.g_banked.g_bank[3].u_macro.mem[row];
      12: return dut.g_dense[3].u_dense.g_banked.g_bank[0].u_macro.mem[row];
      13: return dut.g_dense[3].u_dense.g_banked.g_bank[1].u_macro.mem[row];
      14: return dut.g_dense[3].u_dense.g_banked.g_bank[2].u_macro.mem[row];
      default: return dut.g_dense[3].u_dense.g_banked.g_bank[3].u_macro.mem[row];
    endcase
  endfunction

  function automatic logic [63:0] ks_dense_read(input int unsigned lane);
    case (lane)
      0: return dut.g_dense[0].u_dense.rdata_o;
      1: return dut.g_dense[1].u_dense.rdata_o;
      2: return dut.g_dense[2].u_dense.rdata_o;
      default: return dut.g_dense[3].u_dense.rdata_o;
    endcase
  endfunction

  function automatic logic [63:0] ks_ct_word(input int unsigned a);
    int unsigned row;
    row = a % 256;
    case (a / 256)
      0: return dut.u_ct.g_banked.g_bank[0].u_macro.mem[row];
      1: return dut.u_ct.g_banked.g_bank[1].u_macro.mem[row];
      2: return dut.u_ct.g_banked.g_bank[2].u_macro.mem[row];
      3: return dut.u_ct.g_banked.g_bank[3].u_macro.mem[row];
      4: return dut.u_ct.g_banked.g_bank[4].u_macro.mem[row];
      5: return dut.u_ct.g_banked.g_bank[5].u_macro.mem[row];
      6: return dut.u_ct.g_banked.g_bank[6].u_macro.mem[row];
      default: return dut.u_ct.g_banked.g_bank[7].u_macro.mem[row];
    endcase
  endfunction

  // a wider word would be cut and its upper bits never checked
  initial begin
    if ($bits(dut.g_dense[0].u_dense.g_banked.g_bank[0].u_macro.mem[0]) != 64
        || $bits(dut.u_ct.g_banked.g_bank[0].u_macro.mem[0]) != 64
        || $bits(dut.g_dense[0].u_dense.rdata_o) != 64 || $bits(dut.u_ct.rdata_o) != 64
        || DenseDepth != 4 * 256 || CtDepth != 8 * 256)
      fail("dense or ciphertext RAM words do not have the shape the zero check reads");
  end

  // The secret RAMs, the scratch and the DMA's read buffers at zero, and where public is set the
  // dense and ciphertext RAMs as well, with the errors found. An abort before the key leaves
  // zeroizes the secret RAMs alone.
  function automatic int unsigned ks_expect_clean(input string when, input bit public = 1'b1);
    int unsigned errors_before;
    int unsigned found;
    logic [63:0] word;
    errors_before = tb_errors;
    kg_expect_zero(when);
    if (dut.u_dma.u_dma_chk.zero_left != 0)
      fail($sformatf("%s: %0d words of the DMA's read buffers not zero", when,
                     dut.u_dma.u_dma_chk.zero_left));
    if (!public) return tb_errors - errors_before;
    for (int unsigned lane = 0; lane < MaxLanes; lane++) begin
      found = 0;
      for (int unsigned a = 0; a < DenseDepth; a++) begin
        word = ks_dense_word(lane, a);
        if (word !== '0) begin
          found++;
          if (found <= KgReportWords)
            fail($sformatf("%s: dense RAM of lane %0d word %0d holds 0x%016h", when, lane, a,
                           word));
        end
      end
      if (found > KgReportWords)
        fail($sformatf("%s: dense RAM of lane %0d holds %0d nonzero words", when, lane, found));
      if (ks_dense_read(lane) !== '0)
        fail($sformatf("%s: dense RAM of lane %0d read data is 0x%016h", when, lane,
                       ks_dense_read(lane)));
    end
    found = 0;
    for (int unsigned a = 0; a < CtDepth; a++) begin
      word = ks_ct_word(a);
      if (word !== '0) begin
        found++;
        if (found <= KgReportWords)
          fail($sformatf("%s: ciphertext RAM word %0d holds 0x%016h", when, a, word));
      end
    end
    if (found > KgReportWords)
      fail($sformatf("%s: ciphertext RAM holds %0d nonzero words", when, found));
    if (dut.u_ct.rdata_o !== '0)
      fail($sformatf("%s: ciphertext RAM read data is 0x%016h", when, dut.u_ct.rdata_o));
    return tb_errors - errors_before;
  endfunction

  function automatic void ks_note(inout string names, inout int unsigned count,
                                  input string name);
    count++;
    if (count <= KsReportLimit) names = {names, " ", name};
  endfunction

`define KS_ZERO(PATH) if (dut.u_cmp.PATH !== '0) ks_note(names, count, `"PATH`");
`define KS_GADGET(PATH) \
  `KS_ZERO(PATH.inner0_q) \
  `KS_ZERO(PATH.cross0_q) \
  `KS_ZERO(PATH.blind0_q) \
  `KS_ZERO(PATH.inner1_q) \
  `KS_ZERO(PATH.cross1_q) \
  `KS_ZERO(PATH.blind1_q)

  // every register of dpk_cmp, with the names of those not zero
  function automatic int unsigned ks_cmp_nonzero(output string names);
    int unsigned count;
    names = "";
    count = 0;
    `KS_ZERO(state_q)
    `KS_ZERO(phase_q)
    `KS_ZERO(pass_q)
    `KS_ZERO(share_q)
    `KS_ZERO(u_pass_a.diff0_q)
    `KS_ZERO(u_pass_a.diff1_q)
    `KS_ZERO(u_pass_a.strb_q)
    `KS_ZERO(u_pass_a.valid_q)
    `KS_ZERO(u_pass_a.words_exp_q)
    `KS_ZERO(u_pass_a.bytes_exp_q)
    `KS_ZERO(u_pass_a.words_q)
    `KS_ZERO(u_pass_a.bytes_q)
    `KS_GADGET(u_pass_a.u_acc)
    `KS_GADGET(u_pass_a.u_zero.gen_level[0].u_and)
    `KS_GADGET(u_pass_a.u_zero.gen_level[1].u_and)
    `KS_GADGET(u_pass_a.u_zero.gen_level[2].u_and)
    `KS_GADGET(u_pass_a.u_zero.gen_level[3].u_and)
    `KS_GADGET(u_pass_a.u_zero.gen_level[4].u_and)
    `KS_GADGET(u_pass_a.u_zero.gen_level[5].u_and)
    `KS_ZERO(u_pass_b.diff0_q)
    `KS_ZERO(u_pass_b.diff1_q)
    `KS_ZERO(u_pass_b.strb_q)
    `KS_ZERO(u_pass_b.valid_q)
    `KS_ZERO(u_pass_b.words_exp_q)
    `KS_ZERO(u_pass_b.bytes_exp_q)
    `KS_ZERO(u_pass_b.words_q)
    `KS_ZERO(u_pass_b.bytes_q)
    `KS_GADGET(u_pass_b.u_acc)
    `KS_GADGET(u_pass_b.u_zero.gen_level[0].u_and)
    `KS_GADGET(u_pass_b.u_zero.gen_level[1].u_and)
    `KS_GADGET(u_pass_b.u_zero.gen_level[2].u_and)
    `KS_GADGET(u_pass_b.u_zero.gen_level[3].u_and)
    `KS_GADGET(u_pass_b.u_zero.gen_level[4].u_and)
    `KS_GADGET(u_pass_b.u_zero.gen_level[5].u_and)
    `KS_ZERO(bar0_q)
    `KS_ZERO(bar1_q)
    `KS_ZERO(prime0_q)
    `KS_ZERO(prime1_q)
    `KS_ZERO(bar_loads_q)
    `KS_ZERO(prime_loads_q)
    `KS_GADGET(u_sel_diff)
    `KS_GADGET(u_sel_both)
    `KS_GADGET(u_sel_mask)
    `KS_ZERO(base0_q)
    `KS_ZERO(base1_q)
    `KS_ZERO(sel_write_q)
    `KS_ZERO(out0_q)
    `KS_ZERO(out1_q)
    `KS_ZERO(out_loads_q)
    `KS_ZERO(key_ctx_q)
    `KS_ZERO(show0_q)
    `KS_ZERO(show1_q)
    return count;
  endfunction

  // K_bar, K' and the output register
  function automatic int unsigned ks_keys_nonzero(output string names);
    int unsigned count;
    names = "";
    count = 0;
    `KS_ZERO(bar0_q)
    `KS_ZERO(bar1_q)
    `KS_ZERO(prime0_q)
    `KS_ZERO(prime1_q)
    `KS_ZERO(out0_q)
    `KS_ZERO(out1_q)
    return count;
  endfunction

`undef KS_GADGET
`undef KS_ZERO

`define KS_ALIGN(NAME) \
  if (dut.u_route.u_align.NAME !== '0) ks_note(names, count, `"u_route.u_align.NAME`");

  int unsigned ks_record_words = 0;

  function automatic bit ks_record_word(input logic [63:0] word, input logic [63:0] record[2]);
    if (word != record[0] && word != record[1]) return 1'b0;
    ks_record_words++;
    return 1'b1;
  endfunction

  // the DMA's write buffers and output register and the write aligner, where only the record's
  // own words may stand in share 0
  function automatic int unsigned ks_write_path_nonzero(input logic [63:0] record[2],
                                                        output string names);
    int unsigned count;
    logic [71:0] slot;
    names = "";
    count = 0;
    for (int unsigned k = 0; k < 32; k++) begin
      slot = dut.u_dma.u_wr.g_buffer[0].u_buf.slot_q[k];
      if (slot !== '0 && !ks_record_word(slot[63:0], record))
        ks_note(names, count, $sformatf("u_dma.u_wr.g_buffer[0].u_buf.slot_q[%0d]=0x%018h", k,
                                        slot));
      slot = dut.u_dma.u_wr.g_buffer[1].u_buf.slot_q[k];
      if (slot !== '0)
        ks_note(names, count, $sformatf("u_dma.u_wr.g_buffer[1].u_buf.slot_q[%0d]=0x%018h", k,
                                        slot));
    end
    if (dut.u_dma.u_wr.w_data_q[0] !== '0 && !ks_record_word(dut.u_dma.u_wr.w_data_q[0], record))
      ks_note(names, count, $sformatf("u_dma.u_wr.w_data_q[0]=0x%016h",
                                      dut.u_dma.u_wr.w_data_q[0]));
    if (dut.u_dma.u_wr.w_data_q[1] !== '0)
      ks_note(names, count, $sformatf("u_dma.u_wr.w_data_q[1]=0x%016h",
                                      dut.u_dma.u_wr.w_data_q[1]));
    `KS_ALIGN(prev0_q)
    `KS_ALIGN(prev1_q)
    `KS_ALIGN(out0_q)
    `KS_ALIGN(out1_q)
    `KS_ALIGN(busy_q)
    `KS_ALIGN(prime_q)
    `KS_ALIGN(shift_q)
    `KS_ALIGN(in_words_q)
    `KS_ALIGN(out_words_q)
    `KS_ALIGN(in_count_q)
    `KS_ALIGN(out_count_q)
    `KS_ALIGN(first_strb_q)
    `KS_ALIGN(last_strb_q)
    return count;
  endfunction

`undef KS_ALIGN

  // The clear checks read every register they name: while a key write runs, the output register
  // and the write path hold key words, so both lists must find registers that are not zero.
  function automatic void ks_expect_key_held(input int share);
    logic [63:0] none[2];
    string names;
    int unsigned in_cmp;
    int unsigned in_path;
    none = '{'1, '1};
    in_cmp = ks_cmp_nonzero(names);
    in_path = ks_write_path_nonzero(none, names);
    if (in_cmp == 0 || in_path == 0)
      fail($sformatf("key write of share %0d: %0d registers of dpk_cmp and %0d of the write path hold data, so the clear checks see nothing",
                     share, in_cmp, in_path));
  endfunction

  // dpk_cmp, the DMA's write buffers and the write aligner at zero, the record's own words excepted
  function automatic void ks_expect_cleared(input string when, input logic [63:0] record[2]);
    string names;
    int unsigned count;
    count = ks_cmp_nonzero(names);
    if (count != 0) fail($sformatf("%s: %0d registers of dpk_cmp not zero:%s", when, count, names));
    count = ks_write_path_nonzero(record, names);
    if (count != 0)
      fail($sformatf("%s: %0d write buffer or aligner registers not zero:%s", when, count, names));
  endfunction

  function automatic void ks_expect_keys_clear(input string when);
    string names;
    if (ks_keys_nonzero(names) != 0)
      fail($sformatf("%s: key registers of dpk_cmp not zero:%s", when, names));
  endfunction

  function automatic int ks_key_share(input longint unsigned addr);
    for (int s = 0; s < 2; s++)
      if (ks_job_key[s] != 0 && addr >= ks_job_key[s] && addr < ks_job_key[s] + KeyBytes) return s;
    return -1;
  endfunction

  function automatic longint unsigned ks_beat_addr(input ks_wbeat_t b);
    if (b.burst >= ks_aw_addr.size()) return '1;
    return ks_aw_addr[b.burst] + 8 * b.beat;
  endfunction

  // a descriptor fetch opens the job's bookkeeping
  function automatic void ks_fetched(input longint unsigned addr, input int unsigned owner);
    logic [63:0] w0;
    w0 = u_mem.store.read64(addr);
    if (ks_next_armed && owner != ks_next_from) begin
      ks_expect_keys_clear($sformatf("descriptor fetch of context %0d after a decapsulation on %0d",
                                     owner, ks_next_from));
      ks_next_checks++;
      ks_next_armed = 1'b0;
      ks_seed_armed = 1'b1;
    end
    ks_job_open = 1'b1;
    ks_job_decaps = w0[7:0] == OpDecaps;
    ks_job_ctx = owner;
    ks_job_fetch = cycle;
    ks_job_record = 0;
    ks_job_key[0] = w0[8+FlagKeyMem] ? u_mem.store.read64(addr + 8 * 6) : 0;
    ks_job_key[1] = w0[8+FlagKeyMem] ? u_mem.store.read64(addr + 8 * 7) : 0;
    foreach (ks_step_first[s]) begin
      ks_step_first[s] = 0;
      ks_step_last[s] = 0;
    end
    ks_zero_sweep = 0;
    ks_key_outside = 0;
    ks_write_scans = '{0, 0};
    ks_port_scans = 0;
    ks_record_done = 1'b0;
    ks_clear_done = 1'b0;
    ks_stop_cycle = 0;
    ks_stop_step = KsNoStep;
    ks_stop_held = '0;
    ks_stop_held_before = '0;
    ks_stop_zeroed = 1'b0;
    foreach (ks_after_held[t]) begin
      ks_after_held[t] = '0;
      ks_after_valid[t] = '0;
    end
    ks_trace_step.delete();
    ks_trace_held.delete();
    ks_fetches++;
  endfunction

  // The last cycle of the final clear step, before the record enters the write path and before
  // the clears at the job's end, so nothing of the job may be left.
  function automatic void ks_at_final_clear();
    logic [63:0] none[2];
    string what;
    none = '{'1, '1};
    what = $sformatf("end of the final clear of context %0d, cycle %0d", ks_job_ctx, cycle);
    ks_expect_cleared(what, none);
    ks_clear_done = 1'b1;
  endfunction

  // the record's write response: the RAMs, dpk_cmp and the write path
  function automatic void ks_at_record();
    logic [63:0] record[2];
    string what;
    record[0] = u_mem.store.read64(ks_job_record);
    record[1] = u_mem.store.read64(ks_job_record + 8);
    what = $sformatf("record of context %0d at 0x%08h, cycle %0d", ks_job_ctx, ks_job_record,
                     cycle);
    if (ks_job_decaps) begin
      void'(ks_expect_clean(what, ks_stop_cycle == 0 || ks_stop_alarm || ks_stop_zeroed));
      ks_expect_cleared(what, record);
      ks_next_armed = 1'b1;
      ks_next_from = ks_job_ctx;
    end
    ks_record_done = 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ks_aw_addr.delete();
      ks_b_addr.delete();
      ks_w_open = 1'b0;
      ks_k_open = 1'b0;
      ks_w_burst = 0;
      ks_w_beat = 0;
      ks_job_open = 1'b0;
      ks_job_decaps = 1'b0;
      ks_stop_pulse <= 1'b0;
    end else if (ks_watch) begin
      ks_stop_pulse <= 1'b0;

      // record responses, in order for ID 0
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == 0 && ks_b_addr.size() != 0) begin
        longint unsigned addr;
        addr = ks_b_addr.pop_front();
        if (ks_job_record != 0 && addr == ks_job_record && !ks_record_done) ks_at_record();
      end

      if (!ks_job_open && m_axi_arvalid && m_axi_arready && m_axi_arid == 0 && m_axi_arlen == 15
          && ring_owner(m_axi_araddr) >= 0)
        ks_fetched(m_axi_araddr, ring_owner(m_axi_araddr));

      if (ks_seed_armed && ks_state == KsStSeed) begin
        ks_expect_keys_clear($sformatf("first cycle of the job of context %0d", ks_job_ctx));
        ks_seed_checks++;
        ks_seed_armed = 1'b0;
      end

      if (m_axi_awvalid && m_axi_awready) begin
        ks_aw_addr.push_back(m_axi_awaddr);
        if (m_axi_awid == 0) ks_b_addr.push_back(m_axi_awaddr);
        if (ks_job_open && m_axi_awid == 0 && kg_is_cpl_slot(m_axi_awaddr)) begin
          ks_job_record = m_axi_awaddr;
          ks_job_open = 1'b0;
        end
      end

      if (ks_step == KsStepClear && ks_state == KsStNext && !ks_clear_done) ks_at_final_clear();

      // steps that ran
      if (ks_step != KsNoStep) begin
        if (ks_step_first[ks_step] == 0) ks_step_first[ks_step] = cycle;
        ks_step_last[ks_step] = cycle;
        if (ks_step == KsStepZeroize && ks_state == KsStZero) ks_zero_sweep++;
      end
      if (ks_tracing && ks_job_open) begin
        ks_trace_step.push_back(ks_step);
        ks_trace_held.push_back({ks_ct_held, ks_acc_held});
      end

      if (ks_job_open && ks_stop_cycle == 0
          && (dut.u_seq.host_seq_abort_i === 1'b1 || dut.u_seq.alarm_i === 1'b1)) begin
        ks_stop_cycle = cycle;
        ks_stop_alarm = dut.u_seq.alarm_i === 1'b1;
        ks_stop_step = ks_step;
        ks_stop_held = {ks_ct_held, ks_acc_held};
        ks_stop_held_before = ks_held_q;
        ks_stop_zeroed = dut.u_seq.zeroed_q === 1'b1;
        ks_stop_pulse <= ks_job_decaps;
        ks_stop_cause_alarm <= dut.u_seq.alarm_i === 1'b1;
        ks_stop_at <= ks_step;
        ks_stop_word_held <= {ks_ct_held, ks_acc_held} != 0;
      end
      if (ks_stop_cycle != 0 && cycle - ks_stop_cycle < KsAfterStop) begin
        ks_after_held[cycle-ks_stop_cycle] = {ks_ct_held, ks_acc_held};
        ks_after_valid[cycle-ks_stop_cycle] = {dut.ct_cmp_strm.valid === 1'b1,
                                               dut.acc_cmp_strm0.valid === 1'b1};
      end
      ks_held_q = {ks_ct_held, ks_acc_held};

      // write beats, the first of each key write with every RAM read back
      if (m_axi_wvalid && !ks_w_open) begin
        ks_w_cur = '{cycle, 0, ks_w_burst, ks_w_beat, m_axi_wdata, m_axi_wstrb, ks_step,
                     dut.u_seq.zeroed_q};
        ks_w_open = 1'b1;
        ks_w_scanned = 1'b0;
      end
      if (ks_job_decaps && ks_stop_cycle == 0 && ks_w_open && !ks_w_scanned && ks_w_cur.beat == 0
          && ks_w_cur.burst < ks_aw_addr.size()
          && ks_key_share(ks_aw_addr[ks_w_cur.burst]) >= 0) begin
        int share;
        share = ks_key_share(ks_aw_addr[ks_w_cur.burst]);
        ks_w_scanned = 1'b1;
        void'(ks_expect_clean($sformatf("first beat of the key write of share %0d, cycle %0d",
                                        share, cycle)));
        ks_expect_key_held(share);
        ks_write_scans[share]++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        ks_w_cur.taken = cycle;
        ks_wbeats.push_back(ks_w_cur);
        ks_w_open = 1'b0;
        ks_w_beat++;
        if (m_axi_wlast) begin
          ks_w_burst++;
          ks_w_beat = 0;
        end
      end

      // key port offers, each with every RAM read back
      if (key_valid && !ks_k_open) begin
        ks_k_cur = '{cycle, 0, key_share, key_data, ks_step, dut.u_seq.zeroed_q};
        ks_k_open = 1'b1;
        if (ks_job_decaps && ks_stop_cycle == 0) begin
          void'(ks_expect_clean($sformatf("key port offer of share %0d, cycle %0d", key_share,
                                          cycle)));
          ks_port_scans++;
        end
      end
      if (key_valid && ks_job_decaps && ks_step != KsStepKeyPort) ks_key_outside++;
      if (ks_k_open && key_valid && key_ready) begin
        ks_k_cur.taken = cycle;
        ks_kbeats.push_back(ks_k_cur);
        ks_k_open = 1'b0;
      end else if (ks_k_open && !key_valid) begin
        ks_kbeats.push_back(ks_k_cur);
        ks_k_open = 1'b0;
      end
    end
  end

  // marks of the logs at a job's post
  int unsigned ks_wbeat_mark = 0;
  int unsigned ks_kbeat_mark = 0;
  int unsigned ks_fetch_mark = 0;

  task automatic ks_post(inout kem_job_t job);
    ks_wbeat_mark = ks_wbeats.size();
    ks_kbeat_mark = ks_kbeats.size();
    ks_fetch_mark = ks_fetches;
    kem_post(job);
  endtask

  task automatic ks_wait_fetch(input string what);
    longint unsigned start;
    start = cycle;
    while (ks_fetches == ks_fetch_mark) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("%s: no descriptor fetch within 20000 cycles", what));
        return;
      end
    end
  endtask

  // the program's steps in order, the zeroization before every key write and key port beat,
  // and the key leaving in its own steps alone
  function automatic void ks_expect_delivery(input kem_job_t job, input string what);
    int unsigned order[10] = '{KsStepVPassA, KsStepVPassB, KsStepUPassA, KsStepUPassB,
                               KsStepSelect, KsStepZeroize, KsStepKeyWrite0, KsStepKeyWrite1,
                               KsStepKeyPort, KsStepClear};
    longint unsigned zero_end;
    longint unsigned clear_start;
    int unsigned writes[2];
    int unsigned offers[2];
    bit key_mem;
    bit key_port;
    key_mem = job.desc[0][8+FlagKeyMem];
    key_port = job.desc[0][8+FlagKeyPort];
    foreach (order[i]) begin
      if (ks_step_first[order[i]] == 0)
        fail($sformatf("%s: %s never ran", what, ks_step_name(order[i])));
      else if (i > 0 && ks_step_first[order[i]] <= ks_step_last[order[i-1]])
        fail($sformatf("%s: %s from cycle %0d, %s until cycle %0d", what, ks_step_name(order[i]),
                       ks_step_first[order[i]], ks_step_name(order[i-1]),
                       ks_step_last[order[i-1]]));
    end
    if (ks_zero_sweep == 0) fail($sformatf("%s: the zeroization step swept no RAM", what));
    if (!ks_record_done) fail($sformatf("%s: RAMs and dpk_cmp not checked at the record", what));
    if (!ks_clear_done) fail($sformatf("%s: dpk_cmp not checked after the final clear", what));
    zero_end = ks_step_last[KsStepZeroize];
    clear_start = ks_step_first[KsStepClear];

    writes = '{0, 0};
    for (int unsigned i = ks_wbeat_mark; i < ks_wbeats.size(); i++) begin
      ks_wbeat_t b;
      int share;
      b = ks_wbeats[i];
      share = ks_key_share(ks_beat_addr(b));
      if (share < 0) continue;
      writes[share]++;
      if (b.offered <= zero_end || clear_start == 0 || b.offered >= clear_start
          || b.zeroed !== 1'b1)
        fail($sformatf("%s: key share %0d beat offered in cycle %0d (%s), zeroization until %0d, final clear from %0d",
                       what, share, b.offered, ks_step_name(b.step), zero_end, clear_start));
    end
    for (int s = 0; s < 2; s++) begin
      if (key_mem && writes[s] != KeyBytes / 8)
        fail($sformatf("%s: %0d beats written to key share buffer %0d", what, writes[s], s));
      if (!key_mem && writes[s] != 0)
        fail($sformatf("%s: key share buffer %0d written without KEY_MEM", what, s));
      if (key_mem && ks_write_scans[s] == 0)
        fail($sformatf("%s: RAMs not read back at the key write of share %0d", what, s));
    end

    offers = '{0, 0};
    for (int unsigned i = ks_kbeat_mark; i < ks_kbeats.size(); i++) begin
      ks_kbeat_t k;
      k = ks_kbeats[i];
      offers[k.share]++;
      if (k.step != KsStepKeyPort || k.zeroed !== 1'b1 || k.offered <= zero_end)
        fail($sformatf("%s: key port offer of share %0d in cycle %0d (%s), zeroization until %0d",
                       what, k.share, k.offered, ks_step_name(k.step), zero_end));
      if (k.taken == 0) fail($sformatf("%s: key port beat of share %0d withdrawn", what, k.share));
    end
    if (key_port && (offers[0] != 1 || offers[1] != 1))
      fail($sformatf("%s: %0d share-0 and %0d share-1 key port offers", what, offers[0],
                     offers[1]));
    if (!key_port && offers[0] + offers[1] != 0)
      fail($sformatf("%s: key port offers without KEY_PORT", what));
    if (ks_key_outside != 0)
      fail($sformatf("%s: key_valid_o high in %0d cycles outside the key port step", what,
                     ks_key_outside));
    $display("%s: zeroization in cycles %0d to %0d (%0d sweep cycles), %0d and %0d key beats written, %0d key port offers, final clear from cycle %0d",
             what, ks_step_first[KsStepZeroize], zero_end, ks_zero_sweep, writes[0], writes[1],
             offers[0] + offers[1], clear_start);
  endfunction

  // a small parameter set for the jobs that do not need HQC-1
  task automatic ks_load_small();
    dpk_tb_param_t p;
    dpk_tb_block_t block;
    load_param("top_param_small.hex", p, block);
    kg_param["ks_small"] = p;
    kg_param_block["ks_small"] = block;
  endtask

  function automatic string ks_delivery_name(input int unsigned delivery);
    case (delivery)
      0: return "memory";
      1: return "port";
      default: return "memory and port";
    endcase
  endfunction

  // one decapsulation on the ciphertext given, against the model
  task automatic ks_decaps(input kg_job_t keys, input logic [7:0] ct[], input int unsigned tamper,
                           input int unsigned delivery, input int unsigned lanes_log2,
                           input string label, output kem_job_t job,
                           output kem_result_t result);
    kg_record_t rec;
    job = kem_make(keys, OpDecaps, lanes_log2, delivery != 1, delivery != 0, label);
    foreach (ct[a]) u_mem.store.bytes[job.ct+a] = ct[a];
    if (tamper != 0) kem_tamper(job, tamper);
    ks_post(job);
    kem_collect(job, StOk, rec, result);
  endtask

  // decapsulations at HQC-1 of a valid and a tampered ciphertext with each key delivery, every RAM
  // read back at each key write and key port beat
  task automatic test_key_zero();
    int unsigned tampers[3] = '{2, 1, 3};
    kg_job_t keys;
    kem_job_t job;
    kem_result_t result;
    logic [7:0] valid_ct[];
    logic [255:0] valid_key;
    int unsigned ctx;
    kg_load_all();
    cycle_budget = 100000 + 6 * KemJobBudget;
    kg_jobs_expected = 6;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 50;
    ctx = 9;
    kg_open(ctx);
    ks_watch = 1'b1;
    kem_fixture_keys(ctx, "kg_param_hqc1", keys);
    kem_fixture_encaps(keys, 1'b0, valid_ct, valid_key);
    for (int unsigned run = 0; run < 6; run++) begin
      int unsigned delivery;
      int unsigned tamper;
      string what;
      delivery = run % 3;
      tamper = run < 3 ? 0 : tampers[delivery];
      what = $sformatf("%s to %s", kem_tamper_name(tamper), ks_delivery_name(delivery));
      ks_decaps(keys, valid_ct, tamper, delivery, 2, kem_tamper_name(tamper), job, result);
      ks_expect_delivery(job, what);
      if (tamper == 0 && result.key !== valid_key)
        fail($sformatf("%s: key 0x%064h, encapsulation gave 0x%064h", what, result.key, valid_key));
      if (tamper != 0 && result.key === valid_key) fail({what, ": the tampered ciphertext gave K"});
    end
    kg_expect_idle(500, "after the last job");
    kem_finish();
  endtask

  // decapsulations with each key delivery, each followed by a job of another context
  task automatic test_key_clear();
    int unsigned contexts[2] = '{4, 11};
    kg_job_t keys[2];
    kem_job_t job;
    kem_result_t result;
    logic [7:0] ct[2][];
    logic [255:0] key[2];
    int unsigned next_mark;
    int unsigned seed_mark;
    ks_load_small();
    cycle_budget = 100000 + 4 * KemJobBudget;
    kg_jobs_expected = 4;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 50;
    ks_watch = 1'b1;
    foreach (contexts[i]) begin
      kg_open(contexts[i]);
      kem_fixture_keys(contexts[i], "ks_small", keys[i]);
      kem_fixture_encaps(keys[i], 1'b0, ct[i], key[i]);
    end
    ks_next_armed = 1'b0;
    for (int unsigned delivery = 0; delivery < 3; delivery++) begin
      int unsigned i;
      string what;
      i = delivery % 2;
      what = $sformatf("decapsulation to %s on context %0d", ks_delivery_name(delivery),
                       contexts[i]);
      next_mark = ks_next_checks;
      seed_mark = ks_seed_checks;
      ks_decaps(keys[i], ct[i], 0, delivery, 0, "valid", job, result);
      ks_expect_delivery(job, what);
      if (result.key !== key[i]) fail({what, ": another key than encapsulation's"});
      if (delivery > 0 && (ks_next_checks != next_mark + 1 || ks_seed_checks != seed_mark + 1))
        fail({what, ": the key registers were not read at the job's start"});
    end

    // the next job of the other context
    next_mark = ks_next_checks;
    seed_mark = ks_seed_checks;
    job = kem_make(keys[1], OpEncaps, 0, 1'b1, 1'b1, "after");
    ks_post(job);
    begin
      kg_record_t rec;
      kem_collect(job, StOk, rec, result);
    end
    if (ks_next_checks != next_mark + 1 || ks_seed_checks != seed_mark + 1)
      fail("encapsulation after the last decapsulation: key registers not read at its start");
    $display("key registers read zero at %0d descriptor fetches and %0d job starts, %0d record words seen in the write path",
             ks_next_checks, ks_seed_checks, ks_record_words);

    kg_expect_idle(500, "after the last job");
    kem_finish();
  endtask


  // An offset in the traced job where the step runs: its middle, or where held is set the first
  // cycle of the longest run in which a word waits on a compare input, so that the stop takes
  // effect while the word is still held. -1 when there is none.
  function automatic int ks_pick_offset(input int unsigned step, input bit held,
                                        output int unsigned run_length);
    int first;
    int last;
    int best;
    int start;
    run_length = 0;
    first = -1;
    last = -1;
    foreach (ks_trace_step[i]) begin
      if (ks_trace_step[i] != step) continue;
      if (first < 0) first = i;
      last = i;
    end
    if (first < 0) return -1;
    if (!held) begin
      run_length = last - first + 1;
      return (first + last) / 2;
    end
    best = -1;
    start = -1;
    for (int i = first; i <= last + 1; i++) begin
      if (i <= last && ks_trace_step[i] == step && ks_trace_held[i] != 0) begin
        if (start < 0) start = i;
      end else if (start >= 0) begin
        if (i - start > run_length) begin
          run_length = i - start;
          best = start;
        end
        start = -1;
      end
    end
    return best;
  endfunction

  // a word held in one cycle from the arrival on and gone in the next without being taken
  function automatic bit ks_withdrawn_held();
    for (int unsigned t = 0; t + 1 < KsAfterStop; t++)
      for (int unsigned s = 0; s < 2; s++)
        if (ks_after_held[t][s] && !ks_after_valid[t+1][s]) return 1'b1;
    return 1'b0;
  endfunction

  // cycles from the start of a cause to its arrival at the sequencer, abort and alarm
  int ks_lead[2] = '{3, 3};

  // W beats offered after the stop carry nothing, except the record, and no key offer starts
  function automatic void ks_expect_quiet_after_stop(input string what);
    int unsigned zero_beats;
    zero_beats = 0;
    for (int unsigned i = ks_wbeat_mark; i < ks_wbeats.size(); i++) begin
      ks_wbeat_t b;
      b = ks_wbeats[i];
      if (b.offered <= ks_stop_cycle + KsStopMargin || kg_is_cpl_slot(ks_beat_addr(b))) continue;
      if (b.data != '0 || b.strb != '0)
        fail($sformatf("%s: write beat to 0x%08h offered in cycle %0d with data 0x%016h strobes 0x%02h, the stop came in cycle %0d",
                       what, ks_beat_addr(b), b.offered, b.data, b.strb, ks_stop_cycle));
      else zero_beats++;
    end
    for (int unsigned i = ks_kbeat_mark; i < ks_kbeats.size(); i++) begin
      if (ks_kbeats[i].offered > ks_stop_cycle + 1)
        fail($sformatf("%s: key port offer of share %0d in cycle %0d, the stop came in cycle %0d",
                       what, ks_kbeats[i].share, ks_kbeats[i].offered, ks_stop_cycle));
    end
    if (key_valid) fail($sformatf("%s: key port valid after the record", what));
    if (!ks_record_done) fail($sformatf("%s: RAMs and dpk_cmp not checked at the record", what));
    if (zero_beats != 0) $display("%s: %0d zero beats after the stop", what, zero_beats);
  endfunction

  // a full decapsulation against the model, traced for the next stop
  task automatic ks_full_job(input kg_job_t keys, input logic [7:0] ct[], input logic [255:0] key,
                             input string label);
    kem_job_t job;
    kem_result_t result;
    u_entropy.cfg.restart = 1'b1;
    ks_tracing = 1'b1;
    ks_decaps(keys, ct, 0, 2, 2, label, job, result);
    ks_tracing = 1'b0;
    ks_expect_delivery(job, kem_what(job));
    if (result.key !== key) fail($sformatf("%s: another key than encapsulation's", kem_what(job)));
  endtask

  // one decapsulation stopped by an abort or an alarm aimed at a step, with a word held on a
  // compare input where held is set; the key port step is reached with the consumer holding off
  task automatic ks_stop_job(input kg_job_t keys, input logic [7:0] ct[], input int unsigned step,
                             input bit alarm_cause, input bit held, output bit landed);
    kem_job_t job;
    kem_result_t result;
    kg_record_t rec;
    longint unsigned fire;
    int offset;
    int unsigned run_length;
    string what;
    landed = 1'b0;
    what = $sformatf("%s in %s", alarm_cause ? "alarm" : "abort", ks_step_name(step));
    if (held) what = {what, " with a word held"};
    offset = step == KsStepKeyPort ? 0 : ks_pick_offset(step, held, run_length);
    if (offset < 0) begin
      fail($sformatf("%s: the traced job has no such cycle", what));
      return;
    end
    job = kem_make(keys, OpDecaps, 2, 1'b1, 1'b1, alarm_cause ? "alarm" : "abort");
    foreach (ct[a]) u_mem.store.bytes[job.ct+a] = ct[a];
    u_entropy.cfg.restart = 1'b1;
    if (step == KsStepKeyPort) u_key.cfg.hold = 1'b1;
    ks_post(job);
    ks_wait_fetch(what);

    if (step == KsStepKeyPort) begin
      // share 0 offered for the abort, share 1 after share 0 was taken for the alarm
      while (!key_valid && cycle - ks_job_fetch < KemJobBudget) @(posedge clk);
      if (alarm_cause) begin
        int unsigned beats;
        beats = u_key.cfg.beats.size();
        u_key.cfg.hold = 1'b0;
        while (u_key.cfg.beats.size() == beats && cycle - ks_job_fetch < KemJobBudget)
          @(posedge clk);
        u_key.cfg.hold = 1'b1;
        while (!(key_valid && key_share) && cycle - ks_job_fetch < KemJobBudget) @(posedge clk);
      end
      wait_cycles(10);
      fire = cycle;
    end else begin
      fire = ks_job_fetch + offset - ks_lead[alarm_cause];
      while (cycle < fire) @(posedge clk);
    end
    if (alarm_cause) begin
      @(negedge clk);
      alarm = 1'b1;
    end else begin
      reg_write(ctx_reg(keys.ctx, CtxCtrl), 32'h3);
    end
    while (ks_stop_cycle == 0 && cycle - fire < 1000) @(posedge clk);
    wait_cycles(KsAfterStop + 1);
    if (ks_stop_cycle == 0) begin
      fail($sformatf("%s: the stop never reached the sequencer", what));
    end else begin
      if (step != KsStepKeyPort) ks_lead[alarm_cause] = ks_stop_cycle - fire;
      // held: a word waits at the arrival, and the stop takes it off the input untaken
      landed = ks_stop_step == step && (!held || ks_stop_held != 0 && ks_withdrawn_held());
      $display("%s: aimed at %0d cycles after the fetch (run of %0d), arrived at %0d in %s, words held %b, then %b %b %b %b, offered %b %b %b %b, %s",
               what, offset, run_length, ks_stop_cycle - ks_job_fetch, ks_step_name(ks_stop_step),
               ks_stop_held_before, ks_after_held[0], ks_after_held[1], ks_after_held[2],
               ks_after_held[3], ks_after_valid[0], ks_after_valid[1], ks_after_valid[2],
               ks_after_valid[3], landed ? "landed" : "missed");
    end
    if (alarm_cause) begin
      wait_cycles(KsAlarmHold);
      alarm = 1'b0;
    end
    kem_collect(job, alarm_cause ? StAlarm : StAbort, rec, result);
    u_key.cfg.hold = 1'b0;
    ks_expect_quiet_after_stop(what);
    if (alarm_cause) begin
      reg_write(RegAlarmClear, 32'h1);
      reg_poll(RegStatus, 32'hB, 32'h0, 100000, "alarm cleared and zeroization done");
    end else begin
      reg_write(ctx_reg(keys.ctx, CtxCtrl), 32'h1);
    end
  endtask

  // an abort and, in other runs, an alarm landing in each compare pass with a word held, in the
  // select, the zeroization, each key write, the key port step and the final clear, each followed
  // by a decapsulation against the model
  task automatic test_cmp_stop();
    int unsigned steps[10] = '{KsStepVPassA, KsStepVPassB, KsStepUPassA, KsStepUPassB,
                               KsStepSelect, KsStepZeroize, KsStepKeyWrite0, KsStepKeyWrite1,
                               KsStepKeyPort, KsStepClear};
    kg_job_t keys;
    logic [7:0] ct[];
    logic [255:0] key;
    int unsigned ctx;
    int unsigned jobs;
    ks_load_small();
    ctx = 6;
    jobs = 1;
    cycle_budget = 100000 + 2 * $size(steps) * (KsAttempts + 1) * 40000;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 100;
    u_key.cfg.allow_withdraw = 1'b1;
    kg_open(ctx);
    ks_watch = 1'b1;
    kem_fixture_keys(ctx, "ks_small", keys);
    kem_fixture_encaps(keys, 1'b0, ct, key);
    ks_full_job(keys, ct, key, "reference");
    for (int cause = 0; cause < 2; cause++) begin
      foreach (steps[i]) begin
        bit landed;
        bit held;
        held = steps[i] >= KsStepVPassA && steps[i] <= KsStepUPassB;
        landed = 1'b0;
        for (int attempt = 0; attempt < KsAttempts && !landed; attempt++) begin
          ks_stop_job(keys, ct, steps[i], cause == 1, held, landed);
          ks_full_job(keys, ct, key, $sformatf("after_%s", cause == 1 ? "alarm" : "abort"));
          jobs += 2;
        end
        if (!landed)
          fail($sformatf("no %s landed in %s within %0d attempts", cause == 1 ? "alarm" : "abort",
                         ks_step_name(steps[i]), KsAttempts));
      end
    end
    kg_jobs_expected = jobs;
    $display("compare stops: %0d jobs, %0d stopped", jobs, (jobs - 1) / 2);
    kg_expect_idle(500, "after the last job");
    kem_finish();
  endtask

  // Single faults aimed at the select and the key steps of tampered decapsulations. Each case
  // names what must still be delivered, a bit each for key buffer 0, key buffer 1 and the key
  // port, and its record must carry KEY exactly when a delivery that the descriptor asked for
  // is missing.
  typedef struct {
    string name;
    fault_t f;
    bit key_mem;
    bit key_port;
    logic [2:0] delivers;
  } ks_status_case_t;

  function automatic int unsigned ks_fault_signal(input string name);
    for (int unsigned s = 0; s < FaultSignals; s++) if (fault_name(s) == name) return s;
    fail($sformatf("%s is not a fault place", name));
    return 0;
  endfunction

  function automatic ks_status_case_t ks_status_skip(input string name, input int unsigned step,
                                                     input bit key_mem, input bit key_port,
                                                     input logic [2:0] delivers);
    fault_t f;
    f = '{kind: FaultSkip, signal: 0, bit_index: 0, step: step, last_step: -1, offset: 0};
    return '{name, f, key_mem, key_port, delivers};
  endfunction

  function automatic ks_status_case_t ks_status_bit(input string name, input int unsigned kind,
                                                    input string place,
                                                    input int unsigned bit_index,
                                                    input longint unsigned offset);
    fault_t f;
    f = '{kind: kind, signal: ks_fault_signal(place), bit_index: bit_index, step: KsStepSelect,
          last_step: -1, offset: offset};
    return '{name, f, 1'b1, 1'b1, 3'b000};
  endfunction

  task automatic ks_status_run(input ks_status_case_t sc, input int unsigned cls);
    fault_outcome_t out;
    fault_case_t c;
    logic [2:0] asked;
    int unsigned expected;
    int unsigned key_records;
    string what;
    c = fault_cases[cls];
    what = $sformatf("%s, %s", sc.name, c.name);
    asked = {sc.key_port, sc.key_mem, sc.key_mem};
    expected = (asked & ~sc.delivers) != 0 ? StKey : StOk;
    key_records = ks_key_records;
    fault_job(cls, sc.f, out, sc.key_mem, sc.key_port);
    $display("key status %s: %s: %s, %0d and %0d key bytes written, %0d and %0d port beats", what,
             fault_text(sc.f), fault_verdict(out), out.key_bytes[0], out.key_bytes[1],
             out.port_beats[0], out.port_beats[1]);
    fault_count(c.name, sc.name, sc.f, out);
    if (!out.reached) fail($sformatf("%s: the fault was never applied", what));
    if (out.hung) fail($sformatf("%s: the job hung", what));

    // what reached the buffers and the port, and the status
    for (int unsigned s = 0; s < 2; s++) begin
      int unsigned bytes;
      int unsigned beats;
      bytes = sc.key_mem && sc.delivers[s] ? KeyBytes : 0;
      beats = sc.key_port && sc.delivers[2] ? 1 : 0;
      if (out.key_bytes[s] != bytes || out.key_cover[s] != bytes)
        fail($sformatf("%s: %0d key bytes (%0d distinct) written to key buffer %0d, %0d expected",
                       what, out.key_bytes[s], out.key_cover[s], s, bytes));
      if (out.port_beats[s] != beats)
        fail($sformatf("%s: %0d key port beats of share %0d, %0d expected", what,
                       out.port_beats[s], s, beats));
    end
    if (out.status != expected)
      fail($sformatf("%s: record status %0d, %0d expected", what, out.status, expected));
    if (ks_key_records != key_records + (expected == StKey))
      fail($sformatf("%s: %0d KEY records seen by the cover point, %0d expected", what,
                     ks_key_records - key_records, expected == StKey));

    // a complete delivery is the key of the fault-free job
    if (expected == StOk && sc.key_mem && out.mem_key !== c.value[FaultKeyBar])
      fail($sformatf("%s: key buffers give 0x%064h, K_bar is 0x%064h", what, out.mem_key,
                     c.value[FaultKeyBar]));
    if (expected == StOk && sc.key_port && out.port_key !== c.value[FaultKeyBar])
      fail($sformatf("%s: key port gives 0x%064h, K_bar is 0x%064h", what, out.port_key,
                     c.value[FaultKeyBar]));
  endtask

  task automatic test_key_status();
    ks_status_case_t cases[$];
    fault_load_sets();
    fault_set = fault_set_arg("top_param_k8");
    cycle_budget = 64'hFFFF_FFFF_FFFF;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 100;
    fault_setup(fault_set, 11, 1'b1);
    fault_counts_clear();

    // skips of the select and of each key step, and of a key step the descriptor left out
    cases.push_back(ks_status_skip("select skipped", KsStepSelect, 1'b1, 1'b1, 3'b000));
    cases.push_back(ks_status_skip("key write of share 0 skipped", KsStepKeyWrite0, 1'b1, 1'b1,
                                   3'b110));
    cases.push_back(ks_status_skip("key write of share 1 skipped", KsStepKeyWrite1, 1'b1, 1'b1,
                                   3'b101));
    cases.push_back(ks_status_skip("key port step skipped", KsStepKeyPort, 1'b1, 1'b1, 3'b011));
    cases.push_back(ks_status_skip("key write of share 0 skipped, port only", KsStepKeyWrite0,
                                   1'b0, 1'b1, 3'b100));
    cases.push_back(ks_status_skip("key port step skipped, memory only", KsStepKeyPort, 1'b1,
                                   1'b0, 3'b011));

    // the output register's load enable held from the select on
    cases.push_back(ks_status_bit("output load enable stuck at 0", FaultStuck0,
                                  "dut.u_cmp.sel_write_q", 0, 0));
    cases.push_back(ks_status_bit("output load enable stuck at 1", FaultStuck1,
                                  "dut.u_cmp.sel_write_q", 0, 0));

    // The draw counter moved at a draw: 0 to 4 ends the select after one word, 1 to 3 after
    // three draws and two words, and 3 to 2 draws once more and writes a fifth word.
    cases.push_back(ks_status_bit("select cut to one word", FaultDrawFlip, "dut.u_cmp.phase_q", 2,
                                  0));
    cases.push_back(ks_status_bit("select cut to two words", FaultDrawFlip, "dut.u_cmp.phase_q",
                                  1, 1));
    cases.push_back(ks_status_bit("select drawn once more", FaultDrawFlip, "dut.u_cmp.phase_q", 0,
                                  3));

    fault_phase_begin();
    foreach (cases[i]) ks_status_run(cases[i], 1 + i % (KemRejectClasses - 1));
    fault_phase_end();
    fault_report("key status cases", 1'b0);
  endtask
