module dpk_seq
  import dpk_pkg::*;
  import dpk_seq_pkg::*;
#(
    parameter int unsigned ZeroWords  = ZeroSweepWords,
    parameter int unsigned ResetWords = ResetSweepWords
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alarm_i,

    // host
    input  logic                   host_seq_start_i,
    input  dpk_desc_t              host_seq_desc_i,
    input  dpk_param_t             host_seq_param_i,
    input  logic        [CtxW-1:0] host_seq_ctx_i,
    input  logic                   host_seq_abort_i,
    output logic                   seq_host_done_o,
    output dpk_status_e            seq_host_status_o,
    output logic                   seq_host_ready_o,

    // units
    output dpk_param_t      seq_all_param_o,
    output dpk_unit_vec_t   seq_all_en_o,
    output dpk_unit_vec_t   seq_all_start_o,
    output dpk_unit_vec_t   seq_all_clear_o,
    input  dpk_unit_vec_t   all_seq_done_i,
    output dpk_keccak_cmd_t seq_keccak_cmd_o,
    output dpk_samp_cmd_t   seq_samp_cmd_o,
    output dpk_mul_cmd_t    seq_mul_cmd_o,
    output dpk_rm_cmd_t     seq_rm_cmd_o,
    output dpk_rs_cmd_t     seq_rs_cmd_o,
    output dpk_cmp_cmd_t    seq_cmp_cmd_o,
    input  logic            cmp_seq_key_ok_i,
    output dpk_draw_cmd_t   seq_prng_draw_cmd_o,

    // clock gates
    output dpk_unit_vec_t seq_all_gate_o,
    output logic [MaxLanes-1:0] seq_mul_lane_gate_o,
    output logic seq_dma_gate_next_o,

    // prng
    output logic                  seq_prng_reseed_o,
    input  logic                  prng_seq_ready_i,
    output logic                  seq_prng_boundary_o,
    input  logic                  prng_seq_err_i,
    input  logic [PrngCountW-1:0] prng_seq_left_i,

    // dma
    output logic               seq_dma_cmd_valid_o,
    output dpk_dma_cmd_t       seq_dma_cmd_o,
    input  logic               dma_seq_cmd_ready_i,
    input  logic               dma_seq_done_i,
    input  logic         [1:0] dma_seq_err_i,

    // routes and zeroization
    output dpk_route_cfg_t               seq_route_cfg_o,
    output logic                         seq_route_zero_o,
    output logic                         seq_route_flush_o,
    output logic                         seq_route_zero_all_o,
    output logic           [CtAddrW-1:0] seq_route_zero_addr_o
);

  typedef enum logic [4:0] {
    StReset,
    StIdle,
    StReseed,
    StIssue,
    StWait,
    StNext,
    StDrain,
    StClear,
    StSweep,
    StReport,
    StSeed,
    StFlush,
    StLoad,
    StEarly,
    StZero,
    StZeroFlush,
    StZeroClear
  } dpk_seq_state_e;

  localparam dpk_unit_vec_t BuiltUnits = (dpk_unit_vec_t'(1) << UnitDma)
      | (dpk_unit_vec_t'(1) << UnitPrng) | (dpk_unit_vec_t'(1) << UnitKeccak)
      | (dpk_unit_vec_t'(1) << UnitConv) | (dpk_unit_vec_t'(1) << UnitSamp)
      | (dpk_unit_vec_t'(1) << UnitMul) | (dpk_unit_vec_t'(1) << UnitRm)
      | (dpk_unit_vec_t'(1) << UnitRs) | (dpk_unit_vec_t'(1) << UnitCmp)
      | (dpk_unit_vec_t'(1) << UnitRoute);
  // the compare unit holds its keys and pass results from the job start to its final clear
  localparam dpk_unit_vec_t KeepUnits = (dpk_unit_vec_t'(1) << UnitDma)
      | (dpk_unit_vec_t'(1) << UnitPrng) | (dpk_unit_vec_t'(1) << UnitCmp)
      | (dpk_unit_vec_t'(1) << UnitRoute);

  dpk_seq_state_e state_q, state_d;
  logic [PcW-1:0] pc_q;
  dpk_desc_t desc_q;
  dpk_param_t param_q;
  dpk_status_e status_q;
  logic stop_q;
  dpk_unit_vec_t pending_q;
  logic [CtAddrW:0] sweep_q;
  logic sweep_all_q;
  logic [2:0] clear_count_q;
  logic dma_cmd_sent_q;
  logic dma_busy_q;
  logic alarm_seen_q;
  logic job_q;
  logic zeroed_q;

  dpk_step_t step_rom, step_d, step_next_q, step_q;
  logic step_valid;
  logic [PcW-1:0] rom_pc, scan_pc, run_pc_q, first_pc;

  // The program counter only ever holds a step that the job runs. The scan past the steps that it
  // does not run is registered, because through the rom's read it missed the clock. It has settled
  // by StNext, which comes at least three cycles after any load.
  assign rom_pc = (state_q == StNext) ? run_pc_q : pc_q;

  dpk_seq_rom u_rom (
      .opcode_i  (desc_q.opcode),
      .supplied_i(desc_q.supplied),
      .ks_std_i  (param_q.conf.ks_std),
      .pc_i      (rom_pc),
      .scan_i    (pc_q + 1'b1),
      .valid_o   (step_valid),
      .scan_o    (scan_pc),
      .step_o    (step_rom)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_pc_q <= '0;
    else run_pc_q <= scan_pc;
  end

  // first step of the job, from the descriptor and block as they are taken
  logic first_valid;
  dpk_step_t first_step;

  dpk_seq_rom u_first (
      .opcode_i  (dpk_opcode_e'(host_seq_desc_i.opcode)),
      .supplied_i(host_seq_desc_i.supplied),
      .ks_std_i  (host_seq_param_i.conf.ks_std),
      .pc_i      ('0),
      .scan_i    ('0),
      .valid_o   (first_valid),
      .scan_o    (first_pc),
      .step_o    (first_step)
  );

  // field of a hash input step, from the programmed order
  logic [HashFieldW-1:0] order_code;
  dpk_field_e order_field;

  // positions come from the programs, which use 0 to 4 only
  function automatic logic [HashFieldW-1:0] order_at(
      input logic [HashFieldsMax-1:0][HashFieldW-1:0] order, input logic [2:0] position);
    logic [HashFieldW-1:0] code;
    unique case (position)
      3'd1: code = order[1];
      3'd2: code = order[2];
      3'd3: code = order[3];
      3'd4: code = order[4];
      default: code = order[0];
    endcase
    return code;
  endfunction

  always_comb begin
    unique case (step_rom.keccak_dom)
      DomH: order_code = order_at(param_q.layout.hash_h.order, step_rom.field_position);
      DomG: order_code = order_at(param_q.layout.hash_g.order, step_rom.field_position);
      default: order_code = order_at(param_q.layout.hash_j.order, step_rom.field_position);
    endcase
  end

  always_comb begin
    order_field = FieldNone;
    unique case (step_rom.keccak_dom)
      DomH: order_field = (order_code == HFieldS) ? FieldS : FieldSeedEk;
      DomG: begin
        unique case (order_code)
          GFieldHashEk: order_field = FieldHashEk;
          GFieldMsg: order_field = FieldMsg;
          default: order_field = FieldSalt;
        endcase
      end
      default: begin
        unique case (order_code)
          JFieldHashEk: order_field = FieldHashEk;
          JFieldSigma: order_field = FieldSigma;
          JFieldU: order_field = FieldU;
          JFieldV: order_field = FieldV;
          default: order_field = FieldSalt;
        endcase
      end
    endcase
  end

  // seed_ek has its own slot outside key generation
  logic [ScratchAddrW-1:0] seed_ek_slot;
  assign seed_ek_slot = (desc_q.opcode == OpEncaps) ? SlotSeedEk : SlotDecapsSeedEk;

  // the step as run: the field taken from the order, the sinks of an ek field, and a key delivery
  // that the descriptor did not ask for, that would come before the zeroization, or that would
  // follow anything but exactly one complete select, reduced to an empty step
  logic step_skip;
  assign step_skip = ((step_rom.key_cond == KeyToMem) && !desc_q.key_mem)
      || ((step_rom.key_cond == KeyToPort) && !desc_q.key_port)
      || (step_rom.after_zero && !(zeroed_q && cmp_seq_key_ok_i));

  // u, v and the salt of decapsulation come from the ciphertext ram
  dpk_field_e step_field;
  logic decaps, field_in_ct;
  assign step_field = step_rom.field_by_order ? order_field : step_rom.field;
  assign decaps = desc_q.opcode == OpDecaps;
  assign field_in_ct = decaps && !step_rom.dma_write && ((step_field == FieldU)
      || (step_field == FieldV) || (step_field == FieldSalt));

  always_comb begin
    step_d = step_rom;
    step_d.field = step_field;
    if (field_in_ct && (step_rom.absorb_src == SrcScratch)) step_d.absorb_src = SrcCt;
    if (step_rom.ek_read) begin
      if (order_field == FieldS) begin
        step_d.dense_from_dma = 1'b1;
      end else begin
        step_d.scratch_src = SrcDma;
        step_d.scratch_wr_base = seed_ek_slot;
      end
    end
    if (step_skip) begin
      step_d.en = '0;
      step_d.start = '0;
      step_d.wait_done = '0;
      step_d.clear = '0;
      step_d.zeroize = 1'b0;
    end
  end

  // the coming step, loaded when the job is seeded and as each step ends
  logic rom_load, step_valid_q, field_in_ct_q;

  assign rom_load = (state_q == StSeed) || (state_q == StNext);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_next_q   <= '0;
      step_valid_q  <= 1'b0;
      field_in_ct_q <= 1'b0;
    end else if (rom_load) begin
      step_next_q   <= step_d;
      step_valid_q  <= step_valid;
      field_in_ct_q <= field_in_ct;
    end
  end

  // stop requests
  logic stop_alarm, stop_abort, stop_entropy, stop_dma;
  dpk_status_e stop_status;
  assign stop_alarm = alarm_i && job_q && !stop_q;
  assign stop_abort = host_seq_abort_i && job_q && !stop_q;
  assign stop_entropy = prng_seq_err_i && job_q && !stop_q;
  assign stop_dma = dma_seq_done_i && (dma_seq_err_i != 2'b00) && job_q && !stop_q;

  always_comb begin
    stop_status = status_q;
    if (stop_alarm) stop_status = StAlarm;
    else if (stop_abort) stop_status = StAbort;
    else if (stop_dma) stop_status = dma_seq_err_i[1] ? StWindow : StBus;
    else if (stop_entropy) stop_status = StEntropy;
  end

  logic zeroizing;
  assign zeroizing = (state_q == StClear) || (state_q == StSweep) || (state_q == StFlush);

  logic in_step;
  assign in_step = (state_q == StIssue) || (state_q == StWait) || (state_q == StReseed)
      || (state_q == StNext) || (state_q == StSeed) || (state_q == StLoad) || (state_q == StEarly)
      || (state_q == StZeroClear) || (state_q == StZero) || (state_q == StZeroFlush);

  logic stop_now;
  assign stop_now = in_step && (stop_alarm || stop_abort || stop_entropy || stop_dma);

  // a multiplication that would reach the reseed limit reseeds before it starts
  logic near, near_r, early;

  dpk_seq_reseed u_reseed (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .seq_reseed_chunks_i    (state_q == StSeed),
      .seq_reseed_bound_i     (state_q == StReseed),
      .seq_reseed_sample_i    (state_q == StNext),
      .seq_reseed_omega_i     (param_q.omega),
      .seq_reseed_omega_r_i   (param_q.omega_r),
      .seq_reseed_m_i         (param_q.m),
      .seq_reseed_lanes_log2_i(param_q.lanes_log2),
      .seq_reseed_hiding_i    (param_q.hiding),
      .prng_seq_left_i        (prng_seq_left_i),
      .reseed_seq_near_o      (near),
      .reseed_seq_near_r_o    (near_r)
  );

  assign early = step_next_q.en[UnitMul] && (step_next_q.mul_weight_r ? near_r : near);

  logic all_done;
  assign all_done = ((pending_q & ~all_seq_done_i) == '0);

  logic sweep_end;
  assign sweep_end = sweep_all_q ? (sweep_q == (CtAddrW + 1)'(ResetWords - 1))
                                 : (sweep_q == (CtAddrW + 1)'(ZeroWords - 1));

  // The sweep at the job end is left out only after an in-program zeroization of a job that did
  // not stop. Every ram has stayed zero since, because the steps after it only deliver and clear.
  logic sweep_spared;
  assign sweep_spared = zeroed_q && !stop_q && !sweep_all_q && !(alarm_i && !alarm_seen_q);

  // next state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StReset: state_d = StClear;
      StIdle: begin
        if (alarm_i && !alarm_seen_q) state_d = StClear;
        else if (host_seq_start_i) state_d = StSeed;
      end
      StSeed: state_d = stop_now ? StDrain : StReseed;
      StReseed: begin
        if (stop_now) state_d = StDrain;
        else if (prng_seq_ready_i) state_d = step_valid_q ? StIssue : StDrain;
      end
      StIssue: begin
        if (stop_now) state_d = StDrain;
        else state_d = step_q.zeroize ? StZeroClear : StWait;
      end
      StZeroClear: begin
        if (stop_now) state_d = StDrain;
        else if (clear_count_q == 3'(ClearCycles - 1)) state_d = StZero;
      end
      StZero: begin
        if (stop_now) state_d = StDrain;
        else if (sweep_end) state_d = StZeroFlush;
      end
      StZeroFlush: state_d = stop_now ? StDrain : StWait;
      StWait: begin
        if (stop_now) state_d = StDrain;
        else if (all_done && !dma_busy_q) state_d = StNext;
      end
      StNext: begin
        if (stop_now) state_d = StDrain;
        else state_d = step_q.last ? StClear : StLoad;
      end
      StLoad: begin
        if (stop_now) state_d = StDrain;
        else state_d = early ? StEarly : StIssue;
      end
      StEarly: state_d = stop_now ? StDrain : StReseed;
      StDrain: state_d = StClear;
      StClear: begin
        if (clear_count_q == 3'(ClearCycles - 1)) state_d = sweep_spared ? StFlush : StSweep;
      end
      StSweep: if (sweep_end) state_d = StFlush;
      StFlush: state_d = job_q ? StReport : StIdle;
      StReport: state_d = StIdle;
      default: state_d = StReset;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= StReset;
    else if (state_d != state_q) state_q <= state_d;
  end

  // job registers, loaded at admission only
  logic job_load;
  assign job_load = (state_q == StIdle) && host_seq_start_i && !(alarm_i && !alarm_seen_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q  <= '0;
      param_q <= '0;
    end else if (job_load) begin
      desc_q  <= host_seq_desc_i;
      param_q <= host_seq_param_i;
    end
  end

  logic job_d, job_en;
  always_comb begin
    job_d  = job_q;
    job_en = 1'b0;
    if (job_load) begin
      job_d  = 1'b1;
      job_en = 1'b1;
    end else if (state_q == StReport) begin
      job_d  = 1'b0;
      job_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_q <= 1'b0;
    else if (job_en) job_q <= job_d;
  end

  // in-program zeroization of the job completed
  logic zeroed_en;
  assign zeroed_en = job_load || (state_q == StZeroFlush);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) zeroed_q <= 1'b0;
    else if (zeroed_en) zeroed_q <= !job_load;
  end

  // status of the running job
  logic status_en;
  dpk_status_e status_d;
  always_comb begin
    status_en = 1'b0;
    status_d  = status_q;
    if (job_load) begin
      status_en = 1'b1;
      status_d  = StOk;
    end else if (stop_now) begin
      status_en = 1'b1;
      status_d  = stop_status;
    end else if ((state_q == StReseed) && prng_seq_ready_i && !step_valid_q) begin
      status_en = 1'b1;
      status_d  = StDesc;
    end else if (job_q && alarm_i && zeroizing) begin
      status_en = status_q != StAlarm;
      status_d  = StAlarm;
    end else if (job_q && host_seq_abort_i && zeroizing && (status_q == StOk)) begin
      // the status is fixed only at the report, so an abort during the last sweep still counts
      status_en = 1'b1;
      status_d  = StAbort;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) status_q <= StOk;
    else if (status_en) status_q <= status_d;
  end

  logic stop_en, stop_d;
  assign stop_en = job_load || stop_now || (state_q == StReport);
  assign stop_d  = stop_now;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stop_q <= 1'b0;
    else if (stop_en) stop_q <= stop_d;
  end

  // the alarm is acted on once per assertion
  logic alarm_seen_en;
  assign alarm_seen_en = alarm_seen_q != alarm_i;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alarm_seen_q <= 1'b0;
    else if (alarm_seen_en) alarm_seen_q <= alarm_i;
  end

  // program counter
  logic pc_en;
  logic [PcW-1:0] pc_d;
  always_comb begin
    pc_en = 1'b0;
    pc_d  = pc_q;
    if (job_load) begin
      pc_en = 1'b1;
      pc_d  = first_pc;
    end else if (rom_load) begin
      pc_en = 1'b1;
      pc_d  = rom_pc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pc_q <= '0;
    else if (pc_en) pc_q <= pc_d;
  end

  // done pulses still owed by the current step
  logic pending_en;
  dpk_unit_vec_t pending_d;
  always_comb begin
    pending_en = 1'b0;
    pending_d  = pending_q;
    if (state_q == StIssue) begin
      pending_en = 1'b1;
      pending_d  = step_q.wait_done;
    end else if ((state_q == StWait) && ((pending_q & all_seq_done_i) != '0)) begin
      pending_en = 1'b1;
      pending_d  = pending_q & ~all_seq_done_i;
    end else if ((state_q == StNext) || (state_q == StDrain)) begin
      pending_en = pending_q != '0;
      pending_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pending_q <= '0;
    else if (pending_en) pending_q <= pending_d;
  end

  // commands of the step
  dpk_keccak_cmd_t keccak_cmd_d;
  dpk_samp_cmd_t samp_cmd_d;
  dpk_mul_cmd_t mul_cmd_d;
  dpk_rm_cmd_t rm_cmd_d;
  dpk_rs_cmd_t rs_cmd_d;
  dpk_cmp_cmd_t cmp_cmd_d;
  dpk_draw_cmd_t draw_cmd_d;
  dpk_dma_cmd_t dma_cmd_d;
  dpk_route_cfg_t route_cfg_d;

  // dma command of the step
  logic dma_step;
  assign dma_step = step_next_q.start[UnitDma];

  logic [AxiAddrW-1:0] dma_base;
  always_comb begin
    unique case (step_next_q.dma_buf)
      BufEk:   dma_base = desc_q.ek_addr;
      BufDk0:  dma_base = desc_q.dk0_addr;
      BufDk1:  dma_base = desc_q.dk1_addr;
      BufCt:   dma_base = desc_q.ct_addr;
      BufKey0: dma_base = desc_q.key0_addr;
      BufKey1: dma_base = desc_q.key1_addr;
      BufSupp: dma_base = desc_q.supp_addr;
      default: dma_base = '0;
    endcase
  end

  // packed vector lengths
  logic [ByteLenW-1:0] n_bytes, l_bytes;
  assign n_bytes = ByteLenW'((17'(param_q.n) + 17'd7) >> 3);
  assign l_bytes = ByteLenW'(param_q.l >> 3);

  // seed and salt lengths come from the layout

  function automatic logic [ByteLenW-1:0] len_bytes(
      input dpk_len_e len, input logic [WordCountW-1:0] m, input logic [WordCountW-1:0] l_words,
      input logic [7:0] k);
    logic [ByteLenW-1:0] seed, sigma, salt, bytes;
    seed  = ByteLenW'(param_q.layout.seed_bytes);
    sigma = ByteLenW'(param_q.layout.sigma_bytes);
    salt  = ByteLenW'(param_q.layout.salt_bytes);
    unique case (len)
      LenSeed: bytes = seed;
      LenSigma: bytes = sigma;
      LenSeedSigma: bytes = seed + sigma;
      LenSeed2: bytes = ByteLenW'({param_q.layout.seed_bytes, 1'b0});
      LenDense: bytes = ByteLenW'({m, 3'b000});
      LenEk: bytes = ByteLenW'(param_q.layout.ek_bytes);
      LenTrunc: bytes = ByteLenW'({l_words, 3'b000});
      LenSalt: bytes = salt;
      LenMsg: bytes = ByteLenW'(k);
      LenHash: bytes = ByteLenW'(HashBytes);
      LenHash2: bytes = ByteLenW'(2 * HashBytes);
      LenInH: bytes = seed + n_bytes;
      LenInG: bytes = ByteLenW'(HashBytes) + ByteLenW'(k) + salt;
      LenInJ: bytes = ByteLenW'(HashBytes) + sigma + n_bytes + l_bytes + salt;
      default: bytes = '0;
    endcase
    return bytes;
  endfunction

  function automatic logic [ByteLenW-4:0] words_of_span(input logic [2:0] offset,
                                                        input logic [ByteLenW-1:0] bytes);
    logic [ByteLenW:0] span;
    span = (ByteLenW + 1)'(offset) + (ByteLenW + 1)'(bytes) + (ByteLenW + 1)'(StrbW - 1);
    return (ByteLenW - 3)'(span >> 3);
  endfunction

  // field of the step, where it sits inside the block and in its memory buffer. seed_ek follows
  // seed_dk in the output of I, so it starts seed_bytes into the seed_dk slot, and under the
  // standard's key schedule sigma follows seed_PKE in the same way. A supplied salt sits at byte 0
  // of its buffer.
  localparam logic [7:0] ByteSeedKem = {SlotSeedKem, 3'b000};
  localparam logic [7:0] ByteSigma = {SlotSigma, 3'b000};
  localparam logic [7:0] ByteSeedDk = {SlotSeedDk, 3'b000};
  localparam logic [7:0] ByteSeedPke = {SlotKeygenSeedPke, 3'b000};

  logic [7:0] field_src_byte;
  logic [ByteLenW-1:0] field_bytes, field_offset;
  logic field_in_scratch;

  logic encaps, keygen_std;
  assign encaps = desc_q.opcode == OpEncaps;
  assign keygen_std = (desc_q.opcode == OpKeygen) && param_q.conf.ks_std;

  always_comb begin
    field_src_byte = '0;
    field_bytes = ByteLenW'(param_q.layout.seed_bytes);
    field_offset = '0;
    field_in_scratch = 1'b1;
    unique case (step_next_q.field)
      FieldSeedKem: begin
        field_src_byte = ByteSeedKem;
        field_offset   = param_q.layout.off_seed_kem;
      end
      FieldSigma: begin
        field_src_byte = keygen_std ? ByteSeedPke + 8'(param_q.layout.seed_bytes) : ByteSigma;
        field_bytes    = ByteLenW'(param_q.layout.sigma_bytes);
        field_offset   = param_q.layout.off_sigma;
      end
      FieldSeedDk: begin
        field_src_byte = ByteSeedDk;
        field_offset   = param_q.layout.off_seed_dk;
      end
      FieldSeedPke: field_src_byte = ByteSeedPke;
      FieldSeedEk: begin
        field_src_byte = (desc_q.opcode == OpKeygen) ? ByteSeedDk + 8'(param_q.layout.seed_bytes)
                                                     : {seed_ek_slot, 3'b000};
        field_offset = param_q.layout.off_seed_ek;
      end
      FieldS: begin
        field_bytes = n_bytes;
        field_offset = param_q.layout.off_s;
        field_in_scratch = 1'b0;
      end
      FieldU: begin
        field_bytes = n_bytes;
        field_offset = param_q.layout.off_u;
        field_in_scratch = 1'b0;
      end
      FieldV: begin
        field_bytes = l_bytes;
        field_offset = param_q.layout.off_v;
        field_in_scratch = 1'b0;
      end
      FieldSalt: begin
        field_src_byte = {SlotSalt, 3'b000};
        field_bytes = ByteLenW'(param_q.layout.salt_bytes);
        field_offset = (step_next_q.dma_buf == BufSupp) ? '0 : param_q.layout.off_salt;
        field_in_scratch = encaps;
      end
      FieldHashEk: begin
        field_src_byte = {SlotHashEk, 3'b000};
        field_bytes = ByteLenW'(HashBytes);
      end
      FieldMsg: begin
        field_src_byte = {SlotMsg, 3'b000};
        field_bytes = ByteLenW'(param_q.k);
      end
      FieldTheta: begin
        field_src_byte = encaps ? {SlotEncapsTheta, 3'b000} : {SlotDecapsTheta, 3'b000};
        field_bytes = ByteLenW'(HashBytes);
      end
      // decapsulation takes K from dpk_cmp
      FieldKey: begin
        field_src_byte = {SlotEncapsKey, 3'b000};
        field_bytes = ByteLenW'(HashBytes);
        field_in_scratch = encaps;
      end
      FieldCt: begin
        field_bytes = param_q.layout.ct_bytes;
        field_in_scratch = 1'b0;
      end
      default: begin
        field_bytes = '0;
        field_in_scratch = 1'b0;
      end
    endcase
  end

  // a memory transfer covers the whole words that hold the field; the aligner takes the field from
  // its byte offset on a read and puts it there on a write
  logic buffer_read;
  logic [2:0] field_mem_offset;
  logic [ByteLenW-4:0] field_mem_words;
  logic [3:0] field_scratch_words;

  assign buffer_read = (dma_step && !step_next_q.dma_write) || field_in_ct_q;
  assign field_mem_offset = field_offset[2:0];
  assign field_mem_words = words_of_span(field_mem_offset, field_bytes);

  // the scratch reader runs only for a step that takes its field from the scratch; scratch fields
  // are at most 64 bytes
  logic scratch_source;
  logic [6:0] scratch_span;
  assign scratch_source = (step_next_q.absorb_src == SrcScratch)
      || (step_next_q.dma_wr_src == SrcScratch)
      || (step_next_q.en[UnitRs] && (step_next_q.rs_mode == RsEncode))
      || (step_next_q.en[UnitCmp] && (step_next_q.cmp_mode == CmpKeyLoad));
  assign scratch_span = 7'(field_src_byte[2:0]) + 7'(field_bytes) + 7'(StrbW - 1);
  assign field_scratch_words = (field_in_scratch && scratch_source) ? 4'(scratch_span >> 3) : '0;

  // the ciphertext ram reader takes the whole words that hold the field
  logic [CtAddrW:0] field_ct_words;
  assign field_ct_words = field_in_ct_q ? (CtAddrW + 1)'(field_mem_words) : '0;

  logic dma_sent_en, dma_sent_d;
  always_comb begin
    dma_sent_en = 1'b0;
    dma_sent_d  = dma_cmd_sent_q;
    if (state_q == StIssue) begin
      dma_sent_en = 1'b1;
      dma_sent_d  = 1'b0;
    end else if (seq_dma_cmd_valid_o && dma_seq_cmd_ready_i) begin
      dma_sent_en = 1'b1;
      dma_sent_d  = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dma_cmd_sent_q <= 1'b0;
    else if (dma_sent_en) dma_cmd_sent_q <= dma_sent_d;
  end

  assign seq_dma_cmd_valid_o = (state_q == StWait) && step_q.start[UnitDma] && !dma_cmd_sent_q
      && !stop_q;
  always_comb begin
    dma_cmd_d = '0;
    dma_cmd_d.write = step_next_q.dma_write;
    dma_cmd_d.share = step_next_q.dma_share;
    dma_cmd_d.addr = dma_base;
    dma_cmd_d.bytes = {field_mem_words, 3'b000};
    dma_cmd_d.key = step_next_q.dma_write
        && ((step_next_q.dma_buf == BufKey0) || (step_next_q.dma_buf == BufKey1));
  end

  // dma commands accepted and not yet done
  logic dma_busy_en, dma_busy_d;
  always_comb begin
    dma_busy_en = 1'b0;
    dma_busy_d  = dma_busy_q;
    if (seq_dma_cmd_valid_o && dma_seq_cmd_ready_i) begin
      dma_busy_en = 1'b1;
      dma_busy_d  = 1'b1;
    end else if (dma_seq_done_i || (state_q == StClear)) begin
      dma_busy_en = 1'b1;
      dma_busy_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dma_busy_q <= 1'b0;
    else if (dma_busy_en) dma_busy_q <= dma_busy_d;
  end

  // clear and sweep counters
  logic clearing, clear_en;
  assign clearing = (state_q == StClear) || (state_q == StZeroClear);
  assign clear_en = clearing || (clear_count_q != '0);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) clear_count_q <= '0;
    else if (clear_en) clear_count_q <= clearing ? clear_count_q + 1'b1 : '0;
  end

  logic sweeping, sweep_en;
  assign sweeping = (state_q == StSweep) || (state_q == StZero);
  assign sweep_en = sweeping || (sweep_q != '0);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sweep_q <= '0;
    else if (sweep_en) sweep_q <= (sweeping && !sweep_end) ? sweep_q + 1'b1 : '0;
  end

  logic sweep_all_en, sweep_all_d;
  always_comb begin
    sweep_all_en = 1'b0;
    sweep_all_d  = sweep_all_q;
    if ((state_q == StReset) || (alarm_i && !alarm_seen_q && (state_q != StSweep))
        || ((state_q == StIssue) && step_q.zeroize)) begin
      sweep_all_en = 1'b1;
      sweep_all_d  = 1'b1;
    end else if ((state_q == StFlush) || (state_q == StZeroFlush)) begin
      sweep_all_en = 1'b1;
      sweep_all_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sweep_all_q <= 1'b1;
    else if (sweep_all_en) sweep_all_q <= sweep_all_d;
  end

  // a key generation that ends without an alarm leaves the decoders and the compare unit alone,
  // because it never enabled them
  localparam dpk_unit_vec_t KeygenUnits = BuiltUnits & ~((dpk_unit_vec_t'(1) << UnitRm)
      | (dpk_unit_vec_t'(1) << UnitRs) | (dpk_unit_vec_t'(1) << UnitCmp));
  dpk_unit_vec_t clear_units;
  assign clear_units = (job_q && (desc_q.opcode == OpKeygen) && !alarm_i && !alarm_seen_q) ? KeygenUnits
                                                                                : BuiltUnits;

  // unit controls
  always_comb begin
    seq_all_en_o = '0;
    seq_all_start_o = '0;
    seq_all_clear_o = '0;
    unique case (state_q)
      // dpk_cmp is cleared as each job starts, outside the program, so that its key registers are
      // zero whatever steps the job runs
      StSeed: begin
        seq_all_en_o = (dpk_unit_vec_t'(1) << UnitPrng) | (dpk_unit_vec_t'(1) << UnitCmp);
        seq_all_clear_o = dpk_unit_vec_t'(1) << UnitCmp;
      end
      StReseed, StEarly: seq_all_en_o = dpk_unit_vec_t'(1) << UnitPrng;
      // the zeroization holds its clear for the clear cycles that follow the issue
      StIssue: begin
        seq_all_en_o = step_q.en;
        seq_all_start_o = step_q.start & ~(dpk_unit_vec_t'(1) << UnitDma);
        if (!step_q.zeroize) begin
          seq_all_en_o = step_q.en | step_q.clear;
          seq_all_clear_o = step_q.clear;
        end
      end
      StZeroClear: begin
        seq_all_en_o = step_q.en | step_q.clear;
        seq_all_clear_o = step_q.clear;
      end
      StWait, StLoad, StZero, StZeroFlush: seq_all_en_o = step_q.en;
      StNext: begin
        seq_all_en_o = step_q.en;
        seq_all_clear_o = step_q.en & ~KeepUnits;
        if (step_q.keccak_keep) seq_all_clear_o[UnitKeccak] = 1'b0;
      end
      StDrain: seq_all_en_o = dpk_unit_vec_t'(1) << UnitDma;
      StClear: begin
        seq_all_en_o = clear_units;
        seq_all_clear_o = clear_units;
      end
      // the dma finishes a drain of a stopped job during the sweep
      StSweep, StFlush: begin
        seq_all_en_o = dpk_unit_vec_t'(1) << UnitRoute;
        if (job_q) seq_all_en_o[UnitDma] = 1'b1;
      end
      default: ;
    endcase
  end

  assign seq_prng_reseed_o = (state_q == StSeed) || (state_q == StEarly);

  // A due reseed opens at the boundary before a step that draws, never before a step without the
  // prng, where it would take an entropy word and then wait. After a step without the prng, the
  // prng is disabled and its clock gated off in the load cycle, so the boundary is given in the
  // issue cycle instead, the first in which the coming step has enabled it.
  logic boundary, boundary_at_issue_d, boundary_at_issue_q;
  assign boundary = (state_q == StLoad) && step_next_q.en[UnitPrng] && !early;
  assign boundary_at_issue_d = boundary && !step_q.en[UnitPrng];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) boundary_at_issue_q <= 1'b0;
    else if (boundary_at_issue_d != boundary_at_issue_q) boundary_at_issue_q <= boundary_at_issue_d;
  end

  assign seq_prng_boundary_o = (boundary && step_q.en[UnitPrng])
      || ((state_q == StIssue) && boundary_at_issue_q);

  // unit commands
  function automatic logic [CoefAddrW-1:0] coef_base(
      input dpk_coef_base_e base, input logic [7:0] omega, input logic [7:0] omega_r);
    logic [CoefAddrW-1:0] addr;
    unique case (base)
      CoefOmega: addr = CoefAddrW'(omega);
      CoefOmegaR: addr = CoefAddrW'(omega_r);
      CoefOmegaR2: addr = CoefAddrW'({omega_r, 1'b0});
      default: addr = '0;
    endcase
    return addr;
  endfunction

  logic [7:0] dom;
  logic dom_first;
  logic sha3, rate72;
  always_comb begin
    unique case (step_next_q.keccak_dom)
      DomG: begin
        dom = param_q.dom_g;
        dom_first = param_q.layout.hash_g.dom_first;
        sha3 = param_q.conf.hash_sha3[HashSelG];
        rate72 = param_q.conf.hash_rate72[HashSelG];
      end
      DomH: begin
        dom = param_q.dom_h;
        dom_first = param_q.layout.hash_h.dom_first;
        sha3 = param_q.conf.hash_sha3[HashSelH];
        rate72 = param_q.conf.hash_rate72[HashSelH];
      end
      DomI: begin
        dom = param_q.dom_i;
        dom_first = param_q.layout.dom_first_i;
        sha3 = param_q.conf.hash_sha3[HashSelI];
        rate72 = param_q.conf.hash_rate72[HashSelI];
      end
      DomJ: begin
        dom = param_q.dom_j;
        dom_first = param_q.layout.hash_j.dom_first;
        sha3 = param_q.conf.hash_sha3[HashSelJ];
        rate72 = param_q.conf.hash_rate72[HashSelJ];
      end
      default: begin
        dom = param_q.dom_xof;
        dom_first = param_q.layout.dom_first_xof;
        sha3 = param_q.conf.hash_sha3[HashSelXof];
        rate72 = param_q.conf.hash_rate72[HashSelXof];
      end
    endcase
  end

  always_comb begin
    keccak_cmd_d.absorb_bytes =
        len_bytes(step_next_q.keccak_absorb_len, param_q.m, param_q.l_words, param_q.k);
    keccak_cmd_d.dom = dom;
    keccak_cmd_d.dom_first = dom_first;
    keccak_cmd_d.squeeze_bytes =
        len_bytes(step_next_q.keccak_squeeze_len, param_q.m, param_q.l_words, param_q.k);
    keccak_cmd_d.public_out = step_next_q.keccak_public;
    keccak_cmd_d.sha3 = sha3;
    keccak_cmd_d.rate72 = rate72;

    samp_cmd_d.mode = step_next_q.samp_mode;
    samp_cmd_d.vectors = step_next_q.samp_vectors;
    samp_cmd_d.weight = step_next_q.samp_weight_r ? param_q.omega_r : param_q.omega;
    samp_cmd_d.base = coef_base(step_next_q.samp_base, param_q.omega, param_q.omega_r);
    samp_cmd_d.be = param_q.conf.fw_be;
    samp_cmd_d.chunk = param_q.conf.fw_chunk;
    samp_cmd_d.pad = param_q.conf.fwr_pad;

    mul_cmd_d.sparse1_base = coef_base(step_next_q.mul_sparse1, param_q.omega, param_q.omega_r);
    mul_cmd_d.sparse2_base = coef_base(step_next_q.mul_sparse2, param_q.omega, param_q.omega_r);
    mul_cmd_d.weight = step_next_q.mul_weight_r ? param_q.omega_r : param_q.omega;
    mul_cmd_d.insert = step_next_q.mul_insert;
    rm_cmd_d.mode = step_next_q.rm_mode;
    rs_cmd_d.mode = step_next_q.rs_mode;
    cmp_cmd_d.mode = step_next_q.cmp_mode;
    cmp_cmd_d.pass = step_next_q.cmp_pass;
    cmp_cmd_d.share = step_next_q.dma_share;

    draw_cmd_d.words = 3'(words_of_span(3'd0, len_bytes(step_next_q.draw_len, param_q.m,
                                                        param_q.l_words, param_q.k)));
    draw_cmd_d.secret = step_next_q.draw_secret;
  end

  // route configuration, static while a step runs
  logic [MaxLanes-1:0] lanes;
  always_comb begin
    unique case (param_q.lanes_log2)
      2'd1: lanes = 4'b0011;
      2'd2: lanes = 4'b1111;
      default: lanes = 4'b0001;
    endcase
  end

  always_comb begin
    route_cfg_d.absorb_src = step_next_q.absorb_src;
    route_cfg_d.scratch_src = step_next_q.scratch_src;
    route_cfg_d.dma_wr_src = step_next_q.dma_wr_src;
    route_cfg_d.dense_from_samp = step_next_q.dense_from_samp;
    route_cfg_d.dense_from_dma = step_next_q.dense_from_dma;
    route_cfg_d.dense_from_ct = step_next_q.dense_from_ct;
    route_cfg_d.ct_from_dma = buffer_read && (step_next_q.field == FieldCt);
    route_cfg_d.acc_xor = step_next_q.acc_xor;
    route_cfg_d.acc_to_cmp = step_next_q.en[UnitCmp] && (step_next_q.cmp_mode == CmpWords);
    route_cfg_d.ct_to_cmp = step_next_q.en[UnitCmp] && (step_next_q.cmp_mode == CmpWords);
    route_cfg_d.keccak_to_cmp = step_next_q.en[UnitCmp]
        && ((step_next_q.cmp_mode == CmpKeyBar) || (step_next_q.cmp_mode == CmpKeyPrime));
    route_cfg_d.scratch_to_cmp = step_next_q.en[UnitCmp] && (step_next_q.cmp_mode == CmpKeyLoad);
    route_cfg_d.ct_rd_base = CtAddrW'(field_offset >> 3);
    route_cfg_d.ct_rd_words = field_ct_words;
    route_cfg_d.dense_tail = param_q.n_tail;
    route_cfg_d.dma_share = step_next_q.dma_share;
    route_cfg_d.coef_to_mul = step_next_q.en[UnitMul];
    route_cfg_d.acc_to_mul = step_next_q.en[UnitMul];
    route_cfg_d.dense_to_mul = step_next_q.en[UnitMul];
    route_cfg_d.scratch_rd_base = field_src_byte[7:3];
    route_cfg_d.scratch_rd_words = field_scratch_words;
    route_cfg_d.scratch_rd_pass = step_next_q.scratch_rd_pass;
    route_cfg_d.scratch_wr_base = step_next_q.scratch_wr_base;
    route_cfg_d.acc_rd_pass = step_next_q.acc_rd_pass;
    route_cfg_d.acc_rd_words = (step_next_q.field == FieldV) ? param_q.l_words : param_q.m;
    route_cfg_d.lanes = lanes;
    route_cfg_d.align_in_offset = buffer_read ? field_mem_offset : field_src_byte[2:0];
    route_cfg_d.align_out_offset = step_next_q.dma_write ? field_mem_offset : 3'd0;
    route_cfg_d.align_bytes = field_bytes;
    route_cfg_d.scratch_to_rs = step_next_q.en[UnitRs];
  end

  // step and command registers
  // The step and its commands are loaded one cycle ahead of the issue, so that the length and
  // offset arithmetic reaches no flop outside the sequencer. They are also loaded while clearing,
  // which leaves the routes on the step after the last one.
  logic step_load;
  dpk_seq_cmd_t cmd_q;

  assign step_load = (state_q == StReseed) || (state_q == StLoad) || (state_q == StClear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      cmd_q  <= '0;
    end else if (step_load) begin
      step_q <= step_next_q;
      cmd_q <= '{
          keccak: keccak_cmd_d,
          samp: samp_cmd_d,
          mul: mul_cmd_d,
          rm: rm_cmd_d,
          rs: rs_cmd_d,
          cmp: cmp_cmd_d,
          draw: draw_cmd_d,
          dma: dma_cmd_d,
          route: route_cfg_d
      };
    end
  end

  // Clock gate enables are registered from the next state, so that each is high in exactly the
  // cycles whose closing edge a unit enable needs. Zeroization, a drain and alarm handling open
  // every gate and every lane.
  dpk_unit_vec_t gate_d, gate_q, step_en_next;
  logic [MaxLanes-1:0] lane_gate_d, lane_gate_q;
  logic gate_all, step_zero_next, in_step_next;

  assign step_en_next = step_load ? step_next_q.en : step_q.en;
  assign step_zero_next = step_load ? step_next_q.zeroize : step_q.zeroize;
  assign in_step_next = (state_d == StIssue) || (state_d == StWait) || (state_d == StLoad)
      || (state_d == StNext) || (state_d == StZeroClear) || (state_d == StZero)
      || (state_d == StZeroFlush);
  assign gate_all = (state_d == StDrain) || (state_d == StClear) || (state_d == StSweep)
      || (state_d == StFlush) || (in_step_next && step_zero_next);

  always_comb begin
    gate_d = '0;
    unique case (state_d)
      StSeed: gate_d = (dpk_unit_vec_t'(1) << UnitPrng) | (dpk_unit_vec_t'(1) << UnitCmp);
      StReseed, StEarly: gate_d = dpk_unit_vec_t'(1) << UnitPrng;
      StIssue, StWait, StLoad, StNext, StZeroClear, StZero, StZeroFlush: begin
        gate_d = step_zero_next ? BuiltUnits : step_en_next;
      end
      StDrain, StClear, StSweep, StFlush: gate_d = BuiltUnits;
      default: ;
    endcase
  end

  assign lane_gate_d = gate_all ? '1 : (gate_d[UnitMul] ? lanes : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= '0;
      lane_gate_q <= '0;
    end else if ((gate_d != gate_q) || (lane_gate_d != lane_gate_q)) begin
      gate_q <= gate_d;
      lane_gate_q <= lane_gate_d;
    end
  end

  assign seq_all_gate_o = gate_q;
  assign seq_mul_lane_gate_o = lane_gate_q;

  // the dma registers its enable together with its own hold term
  assign seq_dma_gate_next_o = gate_d[UnitDma];

  // only the scan of the first instance is used
  logic unused_first;
  assign unused_first = ^{first_valid, first_step};

  // the commands carry the rest of the step
  logic unused_step;
  assign unused_step = ^{
    step_q.keccak_absorb_len,
    step_q.keccak_dom,
    step_q.keccak_squeeze_len,
    step_q.keccak_public,
    step_q.samp_mode,
    step_q.rm_mode,
    step_q.rs_mode,
    step_q.cmp_mode,
    step_q.cmp_pass,
    step_q.samp_vectors,
    step_q.samp_weight_r,
    step_q.samp_base,
    step_q.mul_sparse1,
    step_q.mul_sparse2,
    step_q.mul_weight_r,
    step_q.mul_insert,
    step_q.draw_len,
    step_q.draw_secret,
    step_q.dma_write,
    step_q.dma_share,
    step_q.dma_buf,
    step_q.key_cond,
    step_q.job_cond,
    step_q.after_zero,
    step_q.field,
    step_q.field_by_order,
    step_q.field_position,
    step_q.ek_read,
    step_q.absorb_src,
    step_q.scratch_src,
    step_q.dma_wr_src,
    step_q.dense_from_samp,
    step_q.dense_from_dma,
    step_q.dense_from_ct,
    step_q.acc_xor,
    step_q.scratch_rd_pass,
    step_q.scratch_wr_base,
    step_q.acc_rd_pass
  };

  assign seq_keccak_cmd_o = cmd_q.keccak;
  assign seq_samp_cmd_o = cmd_q.samp;
  assign seq_mul_cmd_o = cmd_q.mul;
  assign seq_rm_cmd_o = cmd_q.rm;
  assign seq_rs_cmd_o = cmd_q.rs;
  assign seq_cmp_cmd_o = cmd_q.cmp;
  assign seq_prng_draw_cmd_o = cmd_q.draw;
  // the buffer base and the field offset are added in the issue cycle, a cycle before the
  // command is offered
  logic [ByteLenW-4:0] dma_word_q;
  logic [AxiAddrW-1:0] dma_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dma_word_q <= '0;
    else if (step_load) dma_word_q <= field_offset[ByteLenW-1:3];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dma_addr_q <= '0;
    else if (state_q == StIssue) dma_addr_q <= cmd_q.dma.addr + AxiAddrW'({dma_word_q, 3'b000});
  end

  always_comb begin
    seq_dma_cmd_o = cmd_q.dma;
    seq_dma_cmd_o.addr = dma_addr_q;
  end
  assign seq_route_cfg_o = cmd_q.route;

  assign seq_route_zero_o = sweeping;
  assign seq_route_flush_o = (state_q == StFlush) || (state_q == StZeroFlush);
  assign seq_route_zero_all_o = sweep_all_q;
  assign seq_route_zero_addr_o = sweep_q[CtAddrW-1:0];

  // host side
  assign seq_all_param_o = param_q;
  assign seq_host_ready_o = (state_q == StIdle) && !(alarm_i && !alarm_seen_q);
  assign seq_host_done_o = (state_q == StReport);
  assign seq_host_status_o = status_q;

endmodule
