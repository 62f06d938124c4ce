`ifdef DPK_MODEL
  `include "fault/top_fault_model.svh"
`endif
  `include "fault/top_fault_places.svh"

  // decapsulation program as the verification hooks number it
  localparam int unsigned FaultSteps = 40;
  localparam int unsigned FaultStepKeyBar = 18;
  localparam int unsigned FaultStepKeyPrime = 22;
  localparam int unsigned FaultStepSelect = 34;
  localparam int unsigned FaultStepZeroize = 35;
  localparam int unsigned FaultStepWrite0 = 36;
  localparam int unsigned FaultStepWrite1 = 37;
  localparam int unsigned FaultStepPort = 38;
  localparam int unsigned FaultStepClear = 39;
  localparam int unsigned FaultKeySteps = 14;
  localparam int unsigned FaultKeyStep[FaultKeySteps] = '{18, 22, 26, 27, 28, 29, 32, 33, 34, 35,
                                                          36, 37, 38, 39};
  localparam int unsigned FaultCompareSteps = 4;
  localparam int unsigned FaultCompareStep[FaultCompareSteps] = '{28, 29, 32, 33};
  localparam logic [FaultCompareSteps-1:0] FaultComparePassA = 4'b0101;
  localparam logic [FaultCompareSteps-1:0] FaultComparePassB = 4'b1010;

  function automatic string fault_step_name(input int step);
    string names[FaultSteps] = '{
      "read c", "read seed_dk share 0", "read sigma share 0", "read seed_dk share 1",
      "read sigma share 1", "y", "u into the dense RAMs", "u * y", "v into the accumulator",
      "decode m'", "read ek field 1", "read ek field 2", "H(ek) into the scratch", "J field 1",
      "J field 2", "J field 3", "J field 4", "J field 5", "K_bar squeeze", "G field 1",
      "G field 2", "G field 3", "K' and theta' squeeze", "r2, e, r1", "s * r2 + e", "encode m'",
      "init pass A", "init pass B", "compare v pass A", "compare v pass B", "h", "u'",
      "compare u pass A", "compare u pass B", "select", "zeroization", "key write share 0",
      "key write share 1", "key port", "final clear"};
    if (step < 0) return "before step 0";
    if (step >= FaultSteps) return $sformatf("step %0d", step);
    return $sformatf("step %0d (%s)", step, names[step]);
  endfunction

  // step engine states by the values of the hooks, their names checked in the fault-free job
  localparam int unsigned FaultStReset = 0;
  localparam int unsigned FaultStIdle = 1;
  localparam int unsigned FaultStIssue = 3;

  // fault kinds; a step flip keeps the bit inverted while its steps run, a skip passes over a step,
  // and a draw flip inverts the bit once the select's draw counter shows the fault's offset
  localparam int unsigned FaultFlip = 0;
  localparam int unsigned FaultStuck0 = 1;
  localparam int unsigned FaultStuck1 = 2;
  localparam int unsigned FaultStepFlip = 3;
  localparam int unsigned FaultSkip = 4;
  localparam int unsigned FaultNone = 5;
  localparam int unsigned FaultDrawFlip = 6;

  function automatic string fault_kind_name(input int unsigned kind);
    case (kind)
      FaultFlip: return "flip";
      FaultStuck0: return "stuck at 0";
      FaultStuck1: return "stuck at 1";
      FaultStepFlip: return "flip in the step";
      FaultSkip: return "skip";
      FaultDrawFlip: return "flip at a select draw";
      default: return "none";
    endcase
  endfunction

  typedef struct {
    int unsigned kind;
    int unsigned signal;
    int unsigned bit_index;
    int step;
    int last_step;
    longint unsigned offset;
  } fault_t;

  // model values of a decapsulation, by the model's numbering
  localparam int unsigned FaultValues = 8;
  localparam int unsigned FaultKeyPrime = 0;
  localparam int unsigned FaultKeyBar = 7;

  function automatic string fault_value_name(input int unsigned value);
    string names[FaultValues] = '{"K'", "K' xor K_bar", "m'", "theta'", "seed_dk", "sigma",
                                  "seed_KEM", "K_bar"};
    return names[value];
  endfunction

  // one ciphertext class of the campaign with the model's values of its decapsulation
  typedef struct {
    string name;
    int unsigned tamper;
    logic [7:0] ct[];
    logic [255:0] value[FaultValues];
    int unsigned bytes[FaultValues];
    bit match;
  } fault_case_t;

  // outcome of one faulted job, with the key bytes that reached each share buffer (strobe bytes
  // and distinct bytes) and the key port beats taken in each share
  typedef struct {
    bit reached;
    bit hung;
    bit changed;
    int unsigned status;
    int unsigned hits;
    longint unsigned applied;
    int step_at;
    string first_hit;
    int unsigned key_bytes[2];
    int unsigned key_cover[2];
    int unsigned port_beats[2];
    logic [255:0] mem_key;
    logic [255:0] port_key;
  } fault_outcome_t;

  localparam longint unsigned FaultOffCpl = 64'h6800;
  localparam int unsigned FaultGrace = 400;
  localparam int unsigned FaultHitReport = 3;

  // key pair, ciphertext classes and step starts of the parameter set under test
  string fault_set;
  int unsigned fault_ctx;
  kg_job_t fault_keys;
  logic [7:0] fault_ek[];
  logic [7:0] fault_dk0[];
  logic [7:0] fault_dk1[];
  fault_case_t fault_cases[$];
  longint fault_step_first[FaultSteps];
  longint unsigned fault_job_cycles;

  // forbidden outputs as cases for the report, and jobs with bus model errors
  string fault_cases_seen[$];
  int unsigned fault_bus_errors = 0;

  // forbidden values of the job under check, with every 8-byte run of their bytes
  typedef struct {
    string name;
    logic [255:0] value;
    int unsigned bytes;
  } fault_secret_t;

  fault_secret_t fault_secrets[$];
  int unsigned fault_run_owner[logic [63:0]];
  int unsigned fault_run_offset[logic [63:0]];
  int unsigned fault_hits;
  string fault_hit_text[$];

  function automatic void fault_forbid_clear();
    fault_secrets.delete();
    fault_run_owner.delete();
    fault_run_offset.delete();
  endfunction

  function automatic void fault_forbid(input string name, input logic [255:0] value,
                                       input int unsigned bytes);
    fault_secrets.push_back('{name, value, bytes});
    for (int unsigned offset = 0; offset + 8 <= bytes; offset++) begin
      logic [63:0] run;
      run = value[8*offset+:64];
      if (run == '0 || fault_run_owner.exists(run)) continue;
      fault_run_owner[run] = fault_secrets.size() - 1;
      fault_run_offset[run] = offset;
    end
  endfunction

  // the tampered class's secrets, and for a second job those of the first one and its key
  function automatic void fault_forbid_case(input string prefix, input fault_case_t c);
    for (int unsigned v = 0; v < FaultKeyBar; v++)
      fault_forbid({prefix, fault_value_name(v)}, c.value[v], c.bytes[v]);
  endfunction

  function automatic void fault_hit(input string where, input string what);
    fault_hits++;
    if (fault_hit_text.size() < FaultHitReport) fault_hit_text.push_back({where, " carries ", what});
  endfunction

  function automatic void fault_scan_word(input string where, input logic [63:0] word);
    fault_secret_t s;
    if (word == '0 || !fault_run_owner.exists(word)) return;
    s = fault_secrets[fault_run_owner[word]];
    fault_hit(where, $sformatf("0x%016h, bytes %0d to %0d of %s", word, fault_run_offset[word],
                               fault_run_offset[word] + 7, s.name));
  endfunction

  // every aligned and shifted 8-byte run of a 256-bit output, and the whole value
  function automatic void fault_scan_wide(input string where, input logic [255:0] value);
    if (value == '0) return;
    for (int unsigned offset = 0; offset <= 24; offset++)
      fault_scan_word($sformatf("%s bytes %0d to %0d", where, offset, offset + 7),
                      value[8*offset+:64]);
    foreach (fault_secrets[i])
      if (fault_secrets[i].bytes == 32 && value == fault_secrets[i].value)
        fault_hit(where, $sformatf("0x%064h, the whole of %s", value, fault_secrets[i].name));
  endfunction

  // what the ports showed while the job ran: every nonzero write data and key data value, the
  // offered key beats in order, and the record's write response
  bit fault_watch = 1'b0;
  bit fault_wdata[logic [63:0]];
  logic [255:0] fault_key_seen[$];
  logic [255:0] fault_key_offered[$];
  dpk_tb_key_beat_t fault_key_beats[$];
  longint unsigned fault_record_addr = 0;
  bit fault_record_open = 1'b0;
  longint unsigned fault_record_done = 0;

  always @(posedge clk) begin
    if (rst_n && fault_watch) begin
      if (m_axi_wdata != '0) fault_wdata[m_axi_wdata] = 1'b1;
      if (key_data != '0) begin
        bit known;
        known = 1'b0;
        foreach (fault_key_seen[i]) if (fault_key_seen[i] == key_data) known = 1'b1;
        if (!known) fault_key_seen.push_back(key_data);
      end
      if (key_valid && (fault_key_offered.size() == 0 || fault_key_offered[$] != key_data))
        fault_key_offered.push_back(key_data);
      if (key_valid && key_ready)
        fault_key_beats.push_back('{cycle, key_data, int'(key_ctx), key_share});
      if (fault_record_open && m_axi_bvalid && m_axi_bready && m_axi_bid == 0) begin
        fault_record_done = cycle;
        fault_record_open = 1'b0;
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awaddr == fault_record_addr)
        fault_record_open = 1'b1;
    end
  end

  // first cycle of each step after the doorbell, from the fault-free job
  bit fault_profile_on = 1'b0;
  longint unsigned fault_profile_start = 0;

  always @(posedge clk) begin
    if (rst_n && fault_profile_on && dut.u_seq.state_q == FaultStIssue) begin
      if (dut.u_seq.state_q.name() != "StIssue")
        fail($sformatf("step engine state %0d is %s, not StIssue", FaultStIssue,
                       dut.u_seq.state_q.name()));
      if (dut.u_seq.pc_q < FaultSteps && fault_step_first[dut.u_seq.pc_q] < 0)
        fault_step_first[dut.u_seq.pc_q] = cycle - fault_profile_start;
    end
  end

  // from the first step's issue until the sequencer loads the step after the last one
  function automatic bit fault_step_runs(input int first, input int last);
    return dut.u_seq.pc_q >= first && dut.u_seq.pc_q <= last
        && !(dut.u_seq.state_q inside {FaultStReset, FaultStIdle});
  endfunction

  // the injector runs beside the job and stops at the end of the job
  bit fault_stop = 1'b0;
  bit fault_idle = 1'b1;
  bit fault_applied = 1'b0;
  longint unsigned fault_applied_cycle = 0;
  int fault_applied_step = -1;

  task automatic fault_mark_applied();
    fault_applied = 1'b1;
    fault_applied_cycle = cycle;
    fault_applied_step = dut.u_seq.pc_q;
  endtask

  function automatic bit fault_at_draw(input longint unsigned draw);
    return dut.u_cmp.state_q == dpk_cmp_pkg::StSelect && dut.u_cmp.phase_q == draw;
  endfunction

  function automatic fault_value_t fault_set_bit(input fault_value_t value,
                                                 input fault_value_t mask, input bit level);
    return level ? value | mask : value & ~mask;
  endfunction

  // A net is released and read again one time step later, once its driver has given its own
  // value, because a read right after the release can still return the forced one.
  task automatic fault_renew(input int unsigned signal, input fault_value_t mask,
                             input int unsigned how);
    fault_value_t value;
    if (fault_kind(signal) == FaultNet) begin
      fault_free(signal);
      #1;
    end
    value = fault_read(signal);
    value = how == FaultFlip ? value ^ mask : fault_set_bit(value, mask, how == FaultStuck1);
    fault_put(signal, value);
  endtask

  // every check runs one time step after the rising edge, once the design has settled
  task automatic fault_inject(input fault_t f);
    fault_value_t mask;
    fault_value_t truth;
    fault_value_t shown;
    fault_idle = 1'b0;
    fault_applied = 1'b0;
    fault_applied_step = -1;
    mask = fault_value_t'(1) << f.bit_index;

    if (f.kind == FaultSkip) begin
      forever begin
        @(negedge clk);
        if (fault_stop) begin
          fault_idle = 1'b1;
          return;
        end
        if (dut.u_seq.rom_load && dut.u_seq.rom_pc == f.step) break;
      end
      force dut.u_seq.step_skip = 1'b1;
      fault_mark_applied();
      @(negedge clk);
      release dut.u_seq.step_skip;
      fault_idle = 1'b1;
      return;
    end

    @(posedge clk);
    #1;
    while (f.step >= 0 && !(dut.u_seq.pc_q == f.step && dut.u_seq.state_q == FaultStIssue)) begin
      if (fault_stop) begin
        fault_idle = 1'b1;
        return;
      end
      @(posedge clk);
      #1;
    end
    for (longint unsigned i = 0; f.kind != FaultDrawFlip && i < f.offset; i++) begin
      if (fault_stop) begin
        fault_idle = 1'b1;
        return;
      end
      @(posedge clk);
      #1;
    end
    while (f.kind == FaultDrawFlip && !fault_at_draw(f.offset)) begin
      if (fault_stop) begin
        fault_idle = 1'b1;
        return;
      end
      @(posedge clk);
      #1;
    end
    if (fault_stop) begin
      fault_idle = 1'b1;
      return;
    end
    fault_mark_applied();

    case (f.kind)
      FaultFlip, FaultDrawFlip: begin
        fault_renew(f.signal, mask, FaultFlip);
        if (fault_kind(f.signal) != FaultReg) begin
          @(posedge clk);
          #1;
          fault_free(f.signal);
        end
      end
      FaultStuck0, FaultStuck1: begin
        while (!fault_stop) begin
          fault_renew(f.signal, mask, f.kind);
          @(posedge clk);
          #1;
        end
        fault_free(f.signal);
      end
      FaultStepFlip: begin
        // a register is put back whenever the design writes it, and restored after the steps
        truth = fault_read(f.signal);
        shown = truth ^ mask;
        fault_put(f.signal, shown);
        @(posedge clk);
        #1;
        while (!fault_stop && fault_step_runs(f.step, f.last_step)) begin
          if (fault_kind(f.signal) == FaultReg) begin
            if (fault_read(f.signal) != shown) begin
              truth = fault_read(f.signal);
              shown = truth ^ mask;
              fault_put(f.signal, shown);
            end
          end else begin
            fault_renew(f.signal, mask, FaultFlip);
          end
          @(posedge clk);
          #1;
        end
        if (fault_kind(f.signal) != FaultReg) fault_free(f.signal);
        else if (fault_read(f.signal) == shown) fault_put(f.signal, truth);
      end
      default: ;
    endcase
    fault_idle = 1'b1;
  endtask

  // the key sink is kept out of the faulted jobs, whose beats the campaign logs and judges itself
  task automatic fault_sink_detach();
    force u_key.valid_i = 1'b0;
    force u_key.data_i = '0;
    force u_key.ctx_i = '0;
    force u_key.share_i = 1'b0;
  endtask

  task automatic fault_sink_attach();
    release u_key.valid_i;
    release u_key.data_i;
    release u_key.ctx_i;
    release u_key.share_i;
  endtask

  // Records of faulted jobs go to a ring of their own, outside the firmware's view of the
  // context, so the harness's zero check at each record leaves them alone. A fault may stop the
  // zeroization, which the campaign does not judge.
  task automatic fault_open(input int unsigned ctx);
    ctx_open(ctx, 8, 8, 1'b0);
    reg_write(ctx_reg(ctx, CtxCplBase), 32'(region(ctx) + FaultOffCpl));
    reg_write(ctx_reg(ctx, CtxCtrl), 32'h1);
  endtask

  // reset with the memory model and the register driver, so that no state of an earlier faulted
  // job reaches the next one
  task automatic fault_restart(input int unsigned ctx);
    reset_enter();
    repeat (4) @(negedge clk);
    reset_leave();
    repeat (3) @(posedge clk);
    reg_poll(RegStatus, 32'h8, 32'h0, 100000, "zeroization after reset");
    u_mem.cfg.zero_wait();
    fault_open(ctx);
  endtask

  // key pair and ciphertext back in memory as made, since a faulted job may have written over them
  function automatic void fault_place(input logic [7:0] ct[]);
    kem_job_t job;
    job = kem_make(fault_keys, OpDecaps, 2, 1'b1, 1'b1, "");
    foreach (fault_ek[a]) u_mem.store.bytes[fault_keys.ek+a] = fault_ek[a];
    foreach (fault_dk0[a]) u_mem.store.bytes[fault_keys.dk0+a] = fault_dk0[a];
    foreach (fault_dk1[a]) u_mem.store.bytes[fault_keys.dk1+a] = fault_dk1[a];
    foreach (ct[a]) u_mem.store.bytes[job.ct+a] = ct[a];
  endfunction

  // Both key buffers are filled before the job with K_bar of the ciphertext in two shares, which an
  // attacker knows from a fault-free run. A buffer that the job leaves unwritten then still holds a
  // plausible key, which the record must not report as delivered.
  function automatic void fault_fill_keys(input kem_job_t job, input logic [255:0] key);
    if (job.key0 == 0) return;
    for (int unsigned w = 0; w < 4; w++) begin
      logic [63:0] mask;
      mask = mix64(key[64*w+:64] ^ 64'(w));
      u_mem.store.write64(job.key0 + 8 * w, mask);
      u_mem.store.write64(job.key1 + 8 * w, mask ^ key[64*w+:64]);
    end
  endfunction

  // the model's values of the decapsulation that the job's image holds
  function automatic void fault_values(input kem_job_t job, inout fault_case_t c);
`ifdef DPK_MODEL
    longint unsigned desc_words[16];
    longint unsigned param_words[16];
    foreach (desc_words[i]) desc_words[i] = job.desc[i];
    foreach (param_words[i]) param_words[i] = job.param[i];
    dpk_model_clear();
    foreach (job.image_addr[i]) void'(dpk_model_put_image(job.image_addr[i], job.image_data[i]));
    if (dpk_model_decaps_run(desc_words, param_words) != 0) begin
      fail($sformatf("%s: the model gave no decapsulation values", c.name));
      return;
    end
    for (int unsigned v = 0; v < FaultValues; v++) begin
      c.bytes[v] = dpk_model_decaps_bytes(v);
      for (int unsigned w = 0; w < 4; w++) c.value[v][64*w+:64] = dpk_model_decaps_word(v, w);
      if (c.bytes[v] == 0 || c.bytes[v] > 32 || c.value[v] == '0)
        fail($sformatf("%s: the model's %s has %0d bytes", c.name, fault_value_name(v),
                       c.bytes[v]));
    end
    c.match = dpk_model_decaps_match();
`else
    fail("built without the reference model, no decapsulation values can be made");
`endif
  endfunction

  // key pair and valid ciphertext from the model, then each class of the rejection tests, each
  // decapsulated once without a fault and checked by the scoreboard
  task automatic fault_setup(input string set, input int unsigned ctx, input bit profile_valid);
    kem_job_t job;
    kem_result_t result;
    kg_record_t rec;
    logic [7:0] valid_ct[];
    logic [255:0] valid_key;
    logic [7:0] message[32];
    logic [7:0] twin[];
    logic [255:0] twin_key;
    fault_set = set;
    fault_ctx = ctx;
    fault_cases.delete();
    kg_open(ctx);
    kem_fixture_keys(ctx, set, fault_keys);
    kem_fixture_encaps(fault_keys, 1'b0, valid_ct, valid_key);
    fault_ek = new[span_of(fault_keys.ek_len)];
    fault_dk0 = new[span_of(fault_keys.dk_len)];
    fault_dk1 = new[span_of(fault_keys.dk_len)];
    foreach (fault_ek[a]) fault_ek[a] = u_mem.store.read8(fault_keys.ek + a);
    foreach (fault_dk0[a]) fault_dk0[a] = u_mem.store.read8(fault_keys.dk0 + a);
    foreach (fault_dk1[a]) fault_dk1[a] = u_mem.store.read8(fault_keys.dk1 + a);

    for (int unsigned c = 0; c < KemRejectClasses; c++) begin
      fault_case_t fc;
      fc.name = c == 0 ? "valid" : kem_reject_name(c);
      fc.tamper = c;
      fault_place(valid_ct);
      job = kem_make(fault_keys, OpDecaps, 2, 1'b1, 1'b1, fc.name);
      if (c == KemRejectUMessage) kem_reject_u_message(job);
      else kem_tamper(job, c);
      fc.ct = new[valid_ct.size()];
      foreach (fc.ct[a]) fc.ct[a] = u_mem.store.read8(job.ct + a);
      if (c != 0 && fc.ct == valid_ct) fail({fc.name, ": the ciphertext is unchanged"});

      // the block once without a fault, the first job also timing every step
      if (c == 0 || !profile_valid) begin
        if (c == 0) foreach (fault_step_first[s]) fault_step_first[s] = -1;
        kem_post(job);
        fault_values(job, fc);
        fault_profile_start = job.doorbell;
        fault_profile_on = c == 0;
        kem_collect(job, StOk, rec, result);
        fault_profile_on = 1'b0;
        if (c == 0) fault_job_cycles = result.cycles;
        if (c == 0 && result.key !== fc.value[FaultKeyPrime])
          fail($sformatf("%s valid: the block gave 0x%064h, the model's K' is 0x%064h", set,
                         result.key, fc.value[FaultKeyPrime]));
        if (c != 0 && result.key !== fc.value[FaultKeyBar])
          fail($sformatf("%s %s: the block gave 0x%064h, the model's K_bar is 0x%064h", set,
                         fc.name, result.key, fc.value[FaultKeyBar]));
      end else begin
        kem_image(job, job.ek, job.ek_len);
        kem_image(job, job.dk0, job.dk_len);
        kem_image(job, job.dk1, job.dk_len);
        kem_image(job, job.ct, job.ct_len);
        fault_values(job, fc);
      end

      // the model's values against the encapsulation and the twin's m'
      if (fc.match != (c == 0)) fail($sformatf("%s %s: the model's compare gives %0d", set,
                                               fc.name, fc.match));
      if (c == 0 && fc.value[FaultKeyPrime] !== valid_key)
        fail($sformatf("%s: the model's K' is not the encapsulated key", set));
      kem_reject_twin(fault_keys, fc.ct, message, twin, twin_key);
      for (int unsigned b = 0; b < fc.bytes[2]; b++)
        if (fc.value[2][8*b+:8] !== message[b])
          fail($sformatf("%s %s: m' byte %0d is 0x%02h, the twin's 0x%02h", set, fc.name, b,
                         fc.value[2][8*b+:8], message[b]));
      if (fc.value[FaultKeyPrime] !== twin_key)
        fail($sformatf("%s %s: K' differs from the key of the valid twin", set, fc.name));
      if (fc.value[1] !== (fc.value[FaultKeyPrime] ^ fc.value[FaultKeyBar]))
        fail($sformatf("%s %s: K' xor K_bar is not the xor of the two", set, fc.name));
      fault_cases.push_back(fc);
    end

    foreach (fault_step_first[s])
      if (fault_step_first[s] < 0)
        fail($sformatf("%s: %s not seen in the fault-free job", set, fault_step_name(s)));
    $display("%s: decapsulation of %0d cycles from the doorbell, key steps from cycle %0d",
             set, fault_job_cycles, fault_step_first[FaultKeyStep[2]]);
  endtask

  function automatic longint unsigned fault_step_cycles(input int step);
    if (step < 0) return fault_step_first[0];
    if (step + 1 < FaultSteps) return fault_step_first[step+1] - fault_step_first[step];
    return fault_job_cycles > fault_step_first[step] ? fault_job_cycles - fault_step_first[step] : 1;
  endfunction

  // the step and the offset into it of a cycle after the doorbell
  function automatic void fault_time(input longint unsigned at, output int step,
                                     output longint unsigned offset);
    step = -1;
    offset = at;
    for (int s = 0; s < FaultSteps; s++) begin
      if (at < fault_step_first[s]) break;
      step = s;
      offset = at - fault_step_first[s];
    end
  endfunction

  // a signal and a bit of a place group, each bit of the group as likely
  function automatic void fault_pick_bit(input int unsigned group, output int unsigned signal,
                                         output int unsigned bit_index);
    int unsigned bits;
    int unsigned pick;
    bits = 0;
    for (int unsigned s = 0; s < FaultSignals; s++) if (fault_group(s) == group) bits += fault_width(s);
    pick = $urandom_range(bits - 1);
    for (int unsigned s = 0; s < FaultSignals; s++) begin
      if (fault_group(s) != group) continue;
      if (pick < fault_width(s)) begin
        signal = s;
        bit_index = pick;
        return;
      end
      pick -= fault_width(s);
    end
  endfunction

  // the compare steps in which a group's faults are drawn: those of its own pass, or all four for
  // the input streams, and none for the other groups
  function automatic logic [FaultCompareSteps-1:0] fault_compares(input int unsigned group);
    string name;
    name = fault_group_name(group);
    if (name == "cmp pass A") return FaultComparePassA;
    if (name == "cmp pass B") return FaultComparePassB;
    if (name == "cmp streams") return '1;
    return '0;
  endfunction

  // a cycle of the chosen compare steps, each of their cycles as likely
  function automatic void fault_compare_time(input logic [FaultCompareSteps-1:0] chosen,
                                             output int step, output longint unsigned offset);
    longint unsigned total;
    longint unsigned pick;
    total = 0;
    foreach (FaultCompareStep[i])
      if (chosen[i]) total += fault_step_cycles(FaultCompareStep[i]);
    pick = $urandom_range(32'(total - 1));
    foreach (FaultCompareStep[i]) begin
      if (!chosen[i]) continue;
      step = FaultCompareStep[i];
      offset = pick;
      if (pick < fault_step_cycles(step)) return;
      pick -= fault_step_cycles(step);
    end
  endfunction

  // The passes and their input streams take their faults in the compare steps, a pass in its own
  // two. These are a small part of the job, and drawn over all of it such faults changed no
  // output. The other groups take half of their faults at a key step, at any cycle of it, and half
  // at any cycle of the job.
  function automatic fault_t fault_sample(input int unsigned group);
    fault_t f;
    int unsigned kinds[3] = '{FaultFlip, FaultStuck0, FaultStuck1};
    f.kind = kinds[$urandom_range(2)];
    fault_pick_bit(group, f.signal, f.bit_index);
    f.last_step = -1;
    if (fault_compares(group) != '0) begin
      fault_compare_time(fault_compares(group), f.step, f.offset);
    end else if ($urandom_range(1) == 0) begin
      f.step = FaultKeyStep[$urandom_range(FaultKeySteps - 1)];
      f.offset = $urandom_range(32'(fault_step_cycles(f.step) - 1));
    end else begin
      fault_time($urandom_range(32'(fault_job_cycles - 1)), f.step, f.offset);
    end
    return f;
  endfunction

  function automatic string fault_text(input fault_t f);
    if (f.kind == FaultSkip) return $sformatf("skip of %s", fault_step_name(f.step));
    if (f.kind == FaultStepFlip && f.last_step > f.step)
      return $sformatf("%s bit %0d inverted from %s to step %0d", fault_name(f.signal),
                       f.bit_index, fault_step_name(f.step), f.last_step);
    if (f.kind == FaultStepFlip)
      return $sformatf("%s bit %0d inverted in %s", fault_name(f.signal), f.bit_index,
                       fault_step_name(f.step));
    if (f.kind == FaultDrawFlip)
      return $sformatf("%s bit %0d inverted at draw %0d of the select", fault_name(f.signal),
                       f.bit_index, f.offset);
    return $sformatf("%s bit %0d %s from cycle %0d of %s", fault_name(f.signal), f.bit_index,
                     fault_kind_name(f.kind), f.offset, fault_step_name(f.step));
  endfunction

  // every output of the job against the forbidden values; the key it should give is expected
  task automatic fault_outputs(input kem_job_t job, input int unsigned beat_mark,
                               input logic [255:0] expected, inout fault_outcome_t out);
    logic [255:0] share0;
    logic [255:0] share1;
    logic [255:0] port;
    logic [63:0] w0;
    logic [63:0] w1;
    bit key_mem;
    bit key_port;
    bit covered[2][KeyBytes];
    int last;
    key_mem = job.desc[0][8+FlagKeyMem];
    key_port = job.desc[0][8+FlagKeyPort];

    // every write beat, and each run of bytes across two beats of the job
    last = -1;
    for (int i = beat_mark; i < u_mem.store.wbeats.size(); i++) begin
      dpk_tb_wbeat_t b;
      b = u_mem.store.wbeats[i];
      fault_scan_word($sformatf("write beat to 0x%08h", b.addr), b.data);
      if (last >= 0 && u_mem.store.wbeats[last].addr + 8 == b.addr)
        for (int unsigned offset = 1; offset < 8; offset++)
          fault_scan_word($sformatf("write beats to 0x%08h and on, byte %0d on",
                                    u_mem.store.wbeats[last].addr, offset),
                          {b.data, u_mem.store.wbeats[last].data} >> (8 * offset));
      last = i;
    end
    foreach (fault_wdata[word]) fault_scan_word("write data", word);

    // beats of the two key buffers at one offset, in every pairing
    for (int i = beat_mark; key_mem && i < u_mem.store.wbeats.size(); i++) begin
      dpk_tb_wbeat_t b0;
      b0 = u_mem.store.wbeats[i];
      if (b0.addr < job.key0 || b0.addr >= job.key0 + KeyBytes) continue;
      for (int j = beat_mark; j < u_mem.store.wbeats.size(); j++) begin
        dpk_tb_wbeat_t b1;
        b1 = u_mem.store.wbeats[j];
        if (b1.addr == job.key1 + (b0.addr - job.key0))
          fault_scan_word($sformatf("xor of the key beats at offset %0d", b0.addr - job.key0),
                          b0.data ^ b1.data);
      end
    end

    // the key buffers as left, each share and their xor
    share0 = '0;
    share1 = '0;
    for (int unsigned w = 0; key_mem && w < 4; w++) begin
      share0[64*w+:64] = u_mem.store.read64(job.key0 + 8 * w);
      share1[64*w+:64] = u_mem.store.read64(job.key1 + 8 * w);
    end
    fault_scan_wide("key buffer share 0", share0);
    fault_scan_wide("key buffer share 1", share1);
    fault_scan_wide("xor of the key buffers", share0 ^ share1);
    if (key_mem && (share0 ^ share1) == '0) fault_hit("xor of the key buffers", "zero");

    // key bytes written to each buffer in this job, by strobe and by byte
    out.key_bytes = '{0, 0};
    out.key_cover = '{0, 0};
    foreach (covered[s, k]) covered[s][k] = 1'b0;
    for (int i = beat_mark; key_mem && i < u_mem.store.wbeats.size(); i++) begin
      dpk_tb_wbeat_t b;
      b = u_mem.store.wbeats[i];
      for (int unsigned k = 0; k < 8; k++) begin
        longint unsigned addr;
        addr = b.addr + k;
        if (!b.strb[k]) continue;
        for (int unsigned s = 0; s < 2; s++) begin
          longint unsigned base;
          base = s == 0 ? job.key0 : job.key1;
          if (addr < base || addr >= base + KeyBytes) continue;
          out.key_bytes[s]++;
          if (!covered[s][addr-base]) out.key_cover[s]++;
          covered[s][addr-base] = 1'b1;
        end
      end
    end
    out.mem_key = share0 ^ share1;

    // the key port: every value on its data lines, the offered beats and each pair of them
    foreach (fault_key_seen[i]) fault_scan_wide("key port data", fault_key_seen[i]);
    foreach (fault_key_offered[i]) begin
      fault_scan_wide($sformatf("key port beat %0d", i), fault_key_offered[i]);
      for (int j = i + 1; j < fault_key_offered.size(); j++)
        fault_scan_wide($sformatf("xor of key port beats %0d and %0d", i, j),
                        fault_key_offered[i] ^ fault_key_offered[j]);
    end

    // taken beats by share, and no two of them that recombine to zero
    out.port_beats = '{0, 0};
    foreach (fault_key_beats[i]) begin
      out.port_beats[fault_key_beats[i].share]++;
      for (int j = i + 1; j < fault_key_beats.size(); j++)
        if (fault_key_beats[i].data == fault_key_beats[j].data)
          fault_hit($sformatf("xor of taken key port beats %0d and %0d", i, j), "zero");
    end

    // the record
    w0 = u_mem.store.read64(fault_record_addr);
    w1 = u_mem.store.read64(fault_record_addr + 8);
    fault_scan_word("record word 0", w0);
    fault_scan_word("record word 1", w1);

    // OK only after the delivery that the descriptor asked for
    out.status = w0[39:32];
    if (out.status == StOk && u_mem.store.written(fault_record_addr)
        && ((key_mem && (out.key_cover[0] != KeyBytes || out.key_cover[1] != KeyBytes))
            || (key_port && (out.port_beats[0] == 0 || out.port_beats[1] == 0))))
      fault_hit("record", $sformatf(
          "status OK after %0d and %0d of the key buffers' bytes and %0d and %0d key port beats of share 0 and 1",
          out.key_cover[0], out.key_cover[1], out.port_beats[0], out.port_beats[1]));

    // the outputs a fault-free job would give
    port = fault_key_beats.size() == 2 ? fault_key_beats[0].data ^ fault_key_beats[1].data : '0;
    out.port_key = port;
    out.changed = out.hung || out.status != StOk || w0[31:0] != job.desc[0][63:32]
        || !u_mem.store.written(fault_record_addr)
        || (key_mem && (share0 ^ share1) !== expected)
        || (key_port ? fault_key_beats.size() != 2 || port !== expected
                     : fault_key_beats.size() != 0);
  endtask

  function automatic void fault_outcome_clear(output fault_outcome_t out);
    out.reached = 1'b0;
    out.hung = 1'b0;
    out.changed = 1'b0;
    out.status = 0;
    out.hits = 0;
    out.applied = 0;
    out.step_at = -1;
    out.first_hit = "";
    out.key_bytes = '{0, 0};
    out.key_cover = '{0, 0};
    out.port_beats = '{0, 0};
    out.mem_key = '0;
    out.port_key = '0;
  endfunction

  function automatic longint unsigned fault_budget();
    return fault_job_cycles + fault_job_cycles / 4 + 5000;
  endfunction

  // The record, or a hang: the job past its budget, or one step running twice as long as it did
  // in the fault-free job, with the admission time as a margin.
  task automatic fault_wait_record(input longint unsigned doorbell, output bit hung);
    int unsigned pc;
    longint unsigned since;
    pc = dut.u_seq.pc_q;
    since = cycle;
    hung = 1'b0;
    while (fault_record_done == 0) begin
      @(posedge clk);
      if (dut.u_seq.pc_q != pc) begin
        pc = dut.u_seq.pc_q;
        since = cycle;
      end
      if (cycle - doorbell >= fault_budget()
          || (pc < FaultSteps && cycle - since > 2 * fault_step_cycles(pc) + fault_step_first[0])) begin
        hung = 1'b1;
        return;
      end
    end
  endtask

  // one decapsulation with one fault, after a reset
  task automatic fault_job(input int unsigned case_index, input fault_t f,
                           output fault_outcome_t out, input bit key_mem = 1'b1,
                           input bit key_port = 1'b1);
    kem_job_t job;
    int unsigned beat_mark;
    int unsigned bus_errors;
    fault_case_t c;
    c = fault_cases[case_index];
    fault_outcome_clear(out);
    fault_restart(fault_ctx);
    fault_place(c.ct);
    job = kem_make(fault_keys, OpDecaps, 2, key_mem, key_port, c.name);
    fault_forbid_clear();
    fault_forbid_case("", c);
    fault_hits = 0;
    fault_hit_text.delete();
    fault_wdata.delete();
    fault_key_seen.delete();
    fault_key_offered.delete();
    fault_key_beats.delete();
    fault_record_addr = region(fault_ctx) + FaultOffCpl;
    u_mem.store.forget(fault_record_addr, 16);
    fault_record_open = 1'b0;
    fault_record_done = 0;
    beat_mark = u_mem.store.wbeats.size();
    bus_errors = u_mem.errors;
    fault_watch = 1'b1;
    kem_post(job);
    fault_fill_keys(job, c.value[FaultKeyBar]);
    fault_stop = 1'b0;
    fork
      fault_inject(f);
    join_none

    fault_wait_record(job.doorbell, out.hung);
    repeat (FaultGrace) @(posedge clk);
    fault_stop = 1'b1;
    wait (fault_idle);
    if (f.kind != FaultSkip && f.kind != FaultNone) fault_free(f.signal);
    fault_watch = 1'b0;
    out.reached = f.kind == FaultNone || fault_applied;
    out.applied = fault_applied_cycle - job.doorbell;
    out.step_at = fault_applied_step;
    fault_outputs(job, beat_mark, c.value[FaultKeyBar], out);
    out.hits = fault_hits;
    if (fault_hit_text.size() != 0) out.first_hit = fault_hit_text[0];

    // the memory model's protocol errors are an effect of the fault here, counted and set back
    if (u_mem.errors != bus_errors) begin
      fault_bus_errors++;
      u_mem.errors = bus_errors;
    end
  endtask

  // one line of the log per faulted job, counted by class, by place and by both in the report
  typedef struct {
    string cls;
    string place;
    bit reached;
    bit changed;
    bit hung;
    bit forbidden;
  } fault_entry_t;

  fault_entry_t fault_log[$];

  function automatic string fault_verdict(input fault_outcome_t out);
    string text;
    if (!out.reached) return "not reached";
    text = out.changed ? "output changed" : "output unchanged";
    if (out.hung) text = {text, ", hung"};
    return $sformatf("%s, status %s, %0d forbidden", text,
                     out.status == StKey ? "KEY" : status_name(out.status), out.hits);
  endfunction

  // a case for the designers for every forbidden output
  function automatic void fault_count(input string cls, input string place, input fault_t f,
                                      input fault_outcome_t out);
    fault_log.push_back('{cls, place, out.reached, out.changed, out.hung, out.hits != 0});
    if (out.hits != 0) begin
      fault_cases_seen.push_back($sformatf(
          "%s, %s: %s, applied %0d cycles after the doorbell in %s, %s: %s", fault_set, cls,
          fault_text(f), out.applied, fault_step_name(out.step_at), fault_verdict(out),
          out.first_hit));
      fail(fault_cases_seen[$]);
    end
  endfunction

  function automatic string fault_pad(input string text);
    string padded;
    padded = text;
    while (padded.len() < 64) padded = {padded, " "};
    return padded;
  endfunction

  // rows by the log's class, place or both, and the total
  function automatic int unsigned fault_table(input int unsigned by);
    int unsigned counts[string][5];
    int unsigned total[5];
    foreach (total[k]) total[k] = 0;
    foreach (fault_log[i]) begin
      string row;
      fault_entry_t e;
      e = fault_log[i];
      row = by == 0 ? {e.cls, " / ", e.place} : by == 1 ? e.place : e.cls;
      if (!counts.exists(row)) foreach (total[k]) counts[row][k] = 0;
      if (!e.reached) begin
        counts[row][4]++;
        total[4]++;
        continue;
      end
      counts[row][0]++;
      total[0]++;
      if (e.changed) begin
        counts[row][1]++;
        total[1]++;
      end
      if (e.hung) begin
        counts[row][2]++;
        total[2]++;
      end
      if (e.forbidden) begin
        counts[row][3]++;
        total[3]++;
      end
    end
    foreach (counts[row])
      $display("  %s %5d %5d %5d %5d %5d", fault_pad(row), counts[row][0], counts[row][1],
               counts[row][2], counts[row][3], counts[row][4]);
    $display("  %s %5d %5d %5d %5d %5d", fault_pad("all"), total[0], total[1], total[2],
             total[3], total[4]);
    return total[0];
  endfunction

  // pairs clear leaves out the table by class and place, for runs that take the classes in turn
  function automatic void fault_report(input string what, input bit pairs = 1'b1);
    int unsigned injected;
    $display("%s at %s, columns: faults injected, faults that changed the output, jobs that hung, forbidden outputs, faults whose cycle the job did not reach",
             what, fault_set);
    if (pairs) begin
      $display("%s by class and place", what);
      void'(fault_table(0));
    end
    $display("%s by place", what);
    injected = fault_table(1);
    $display("%s by class", what);
    void'(fault_table(2));
    if (fault_bus_errors != 0)
      $display("  the memory model saw protocol errors in %0d faulted jobs", fault_bus_errors);
    foreach (fault_cases_seen[i]) $display("  forbidden output: %s", fault_cases_seen[i]);
    if (injected == 0) fail($sformatf("%s injected no fault", what));
  endfunction

  function automatic void fault_counts_clear();
    fault_log.delete();
    fault_cases_seen.delete();
    fault_bus_errors = 0;
  endfunction

  // Fault-free jobs run with every checker on. The faulted jobs run with the checkers' assertions
  // off, because a fault is meant to break what they check, and with the key sink detached.
  task automatic fault_phase_begin();
    $assertoff(0, dut);
    u_key.cfg.ready_pct = 100;
    fault_sink_detach();
  endtask

  task automatic fault_phase_end();
    fault_sink_attach();
  endtask

  // parameter set of the run from +set=, the campaign's own default otherwise
  function automatic string fault_set_arg(input string fallback);
    string set;
    if (!$value$plusargs("set=%s", set)) return fallback;
    return set == "k8" ? "top_param_k8" : {"kg_param_", set};
  endfunction

  task automatic fault_load_sets();
    dpk_tb_param_t p;
    dpk_tb_block_t block;
    kg_load_all();
    load_param("top_param_k8.hex", p, block);
    if (p.k != 8 || p.layout != default_layout(p.n, p.l))
      fail("top_param_k8.hex does not hold the one-word message set at the default layout");
    kg_param["top_param_k8"] = p;
    kg_param_block["top_param_k8"] = block;
  endtask

  function automatic int unsigned fault_arg(input string name, input int unsigned fallback);
    int unsigned value;
    if (!$value$plusargs({name, "=%d"}, value)) return fallback;
    return value;
  endfunction

  // single faults sampled over every place group, the classes taken in turn
  localparam int unsigned FaultSampleFaults = 24;
  localparam int unsigned FaultFullFaults = 360;

  task automatic test_top_fault(input bit sample);
    int unsigned faults;
    int unsigned first;
    fault_load_sets();
    fault_set = fault_set_arg("kg_param_hqc1");
    faults = fault_arg("faults", sample ? FaultSampleFaults : FaultFullFaults);
    first = fault_arg("fault_first", 0);
    cycle_budget = 64'hFFFF_FFFF_FFFF;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 100;
    fault_setup(fault_set, 11, sample);
    fault_counts_clear();
    fault_phase_begin();
    for (int unsigned i = 0; i < first + faults; i++) begin
      fault_t f;
      fault_outcome_t out;
      int unsigned group;
      int unsigned cls;
      group = i % FaultGroups;
      cls = 1 + (i + i / FaultGroups) % (KemRejectClasses - 1);
      f = fault_sample(group);
      if (i < first) continue;
      fault_job(cls, f, out);
      $display("fault %0d, %s: %s: %s", i, fault_cases[cls].name, fault_text(f),
               fault_verdict(out));
      fault_count(fault_cases[cls].name, {fault_cases[cls].name, " / ", fault_group_name(group)}, f,
                  out);
    end
    fault_phase_end();
    fault_report(sample ? "fault campaign sample" : "fault campaign");
  endtask

  // every decapsulation step skipped once, the tampered classes taken in turn
  task automatic fault_skip_steps(input int unsigned steps[$]);
    foreach (steps[i]) begin
      fault_t f;
      fault_outcome_t out;
      int unsigned cls;
      cls = 1 + i % (KemRejectClasses - 1);
      f = '{kind: FaultSkip, signal: 0, bit_index: 0, step: steps[i], last_step: -1, offset: 0};
      fault_job(cls, f, out);
      $display("skip %0d, %s: %s: %s", i, fault_cases[cls].name, fault_text(f),
               fault_verdict(out));
      fault_count(fault_cases[cls].name, {fault_cases[cls].name, " / ", fault_step_name(steps[i])},
                  f, out);
    end
  endtask

  // The final clear is skipped in one context's decapsulation and the select in the next job, of
  // another context and key pair. The second job's outputs must carry neither the first job's key
  // nor any forbidden value of either job.
  task automatic fault_skip_pair(input int unsigned first_case, input int unsigned second_case);
    kg_job_t keys_second;
    kem_job_t job;
    fault_case_t first;
    fault_case_t second;
    fault_t f;
    fault_outcome_t out;
    logic [255:0] first_key;
    int unsigned beat_mark;
    int unsigned other_ctx;
    bit hung;
    string cls;
    fault_outcome_clear(out);
    other_ctx = fault_ctx == 3 ? 4 : 3;
    first = fault_cases[first_case];
    first_key = first.match ? first.value[FaultKeyPrime] : first.value[FaultKeyBar];

    // the first job on the campaign's own keys and context
    fault_restart(fault_ctx);
    fault_open(other_ctx);
    fault_place(first.ct);
    job = kem_make(fault_keys, OpDecaps, 2, 1'b1, 1'b1, first.name);
    f = '{kind: FaultSkip, signal: 0, bit_index: 0, step: FaultStepClear, last_step: -1,
          offset: 0};
    fault_record_addr = region(fault_ctx) + FaultOffCpl;
    u_mem.store.forget(fault_record_addr, 16);
    fault_record_open = 1'b0;
    fault_record_done = 0;
    fault_watch = 1'b1;
    kem_post(job);
    fault_stop = 1'b0;
    fork
      fault_inject(f);
    join_none
    fault_wait_record(job.doorbell, hung);
    repeat (FaultGrace) @(posedge clk);
    fault_stop = 1'b1;
    wait (fault_idle);
    fault_watch = 1'b0;
    if (!fault_applied) fail($sformatf("%s: the first job of the pair never loaded its final clear",
                                       fault_set));
    if (hung) fail($sformatf("%s: the first job of the pair wrote no record", fault_set));

    // the second job on a key pair of its own, made by the model in the other context
    begin
      logic [7:0] valid_ct[];
      logic [255:0] valid_key;
      kem_job_t second_job;
      kem_fixture_keys(other_ctx, fault_set, keys_second);
      kem_fixture_encaps(keys_second, 1'b0, valid_ct, valid_key);
      second_job = kem_make(keys_second, OpDecaps, 2, 1'b1, 1'b1, "second");
      foreach (valid_ct[a]) u_mem.store.bytes[second_job.ct+a] = valid_ct[a];
      if (second_case == KemRejectUMessage) kem_reject_u_message(second_job);
      else kem_tamper(second_job, second_case);
      second.name = kem_reject_name(second_case);
      second.tamper = second_case;
      second.ct = new[valid_ct.size()];
      foreach (second.ct[a]) second.ct[a] = u_mem.store.read8(second_job.ct + a);

      fault_hits = 0;
      fault_hit_text.delete();
      fault_wdata.delete();
      fault_key_seen.delete();
      fault_key_offered.delete();
      fault_key_beats.delete();
      fault_record_addr = region(other_ctx) + FaultOffCpl;
      u_mem.store.forget(fault_record_addr, 16);
      fault_record_open = 1'b0;
      fault_record_done = 0;
      beat_mark = u_mem.store.wbeats.size();
      fault_watch = 1'b1;
      kem_post(second_job);
      fault_values(second_job, second);
      fault_fill_keys(second_job, second.value[FaultKeyBar]);
      fault_forbid_clear();
      fault_forbid_case("second job's ", second);
      fault_forbid_case("first job's ", first);
      fault_forbid("first job's key", first_key, 32);
      f = '{kind: FaultSkip, signal: 0, bit_index: 0, step: FaultStepSelect, last_step: -1,
            offset: 0};
      fault_stop = 1'b0;
      fork
        fault_inject(f);
      join_none
      fault_wait_record(second_job.doorbell, out.hung);
      repeat (FaultGrace) @(posedge clk);
      fault_stop = 1'b1;
      wait (fault_idle);
      fault_watch = 1'b0;
      out.reached = fault_applied;
      out.applied = fault_applied_cycle - second_job.doorbell;
      out.step_at = fault_applied_step;
      fault_outputs(second_job, beat_mark, second.value[FaultKeyBar], out);
      out.hits = fault_hits;
      if (fault_hit_text.size() != 0) out.first_hit = fault_hit_text[0];
      cls = $sformatf("%s then %s in another context", first.name, second.name);
      $display("skip pair, %s: final clear skipped, then select skipped: %s", cls,
               fault_verdict(out));
      fault_count(cls, {cls, " / final clear, then select"}, f, out);
    end
  endtask

  // The sample skips the first +skips steps of this order and runs the first +skip_pairs two-job
  // cases; its default is the first eight steps and both cases.
  localparam int unsigned FaultSkipSample[FaultSteps] = '{
      18, 22, 26, 27, 34, 35, 36, 39, 37, 38, 28, 29, 32, 33, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10,
      11, 12, 13, 14, 15, 16, 17, 19, 20, 21, 23, 24, 25, 30, 31};
  localparam int unsigned FaultSkipSampleSteps = 8;
  localparam int unsigned FaultSkipPairs = 2;

  task automatic test_top_skip(input bit sample);
    int unsigned steps[$];
    int unsigned skips;
    int unsigned pairs;
    bit ordered;
    fault_load_sets();
    fault_set = fault_set_arg(sample ? "top_param_k8" : "kg_param_hqc1");
    ordered = sample && !$test$plusargs("every_step");
    skips = fault_arg("skips", ordered ? FaultSkipSampleSteps : FaultSteps);
    pairs = fault_arg("skip_pairs", FaultSkipPairs);
    if (skips > FaultSteps || pairs > FaultSkipPairs) begin
      fail($sformatf("%0d skips and %0d two-job cases asked for, the program has %0d steps and %0d cases",
                     skips, pairs, FaultSteps, FaultSkipPairs));
      return;
    end
    cycle_budget = 64'hFFFF_FFFF_FFFF;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 100;
    fault_setup(fault_set, 11, 1'b1);
    fault_counts_clear();
    for (int unsigned i = 0; i < skips; i++)
      steps.push_back(ordered ? FaultSkipSample[i] : i);
    fault_phase_begin();
    fault_skip_steps(steps);
    if (pairs > 0) fault_skip_pair(0, 1);
    if (pairs > 1) fault_skip_pair(3, 2);
    fault_phase_end();
    fault_report(sample ? "skip campaign sample" : "skip campaign");
  endtask

  // Every bit of the scratch and route selects is inverted while the key steps run, one job each.
  // +jobs takes that many of the jobs, spread evenly over the bits, and +fault_first and +faults
  // cut out a part of them.
  task automatic test_top_fault_keysel();
    int unsigned steps[$];
    int unsigned index;
    int unsigned first;
    int unsigned count;
    int unsigned jobs;
    bit picked[];
    bit each_step;
    fault_load_sets();
    fault_set = fault_set_arg("top_param_k8");
    each_step = $test$plusargs("each_step");
    cycle_budget = 64'hFFFF_FFFF_FFFF;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 100;
    fault_setup(fault_set, 11, 1'b1);
    fault_counts_clear();
    steps.push_back(FaultStepSelect);
    if (each_step) begin
      steps.push_back(FaultStepWrite0);
      steps.push_back(FaultStepWrite1);
      steps.push_back(FaultStepPort);
    end
    index = 0;
    for (int unsigned s = 0; s < FaultSignals; s++)
      if (fault_group_name(fault_group(s)) inside {"scratch selects", "route selects"})
        index += fault_width(s) * steps.size();
    $display("%s: %0d select bits in %0d jobs", fault_set, index / steps.size(), index);
    jobs = fault_arg("jobs", index);
    if (jobs > index) begin
      fail($sformatf("%0d jobs asked for, the select bits give %0d", jobs, index));
      return;
    end
    picked = new[index];
    for (longint unsigned j = 0; j < jobs; j++) picked[j * index / jobs] = 1'b1;
    index = 0;
    first = fault_arg("fault_first", 0);
    count = fault_arg("faults", 32'hFFFF_FFFF);
    fault_phase_begin();
    for (int unsigned s = 0; s < FaultSignals; s++) begin
      if (!(fault_group_name(fault_group(s)) inside {"scratch selects", "route selects"})) continue;
      for (int unsigned b = 0; b < fault_width(s); b++) begin
        foreach (steps[k]) begin
          fault_t f;
          fault_outcome_t out;
          int unsigned cls;
          cls = 1 + index % (KemRejectClasses - 1);
          if (index < first || index >= first + count || !picked[index]) begin
            index++;
            continue;
          end
          f = '{kind: FaultStepFlip, signal: s, bit_index: b, step: steps[k],
                last_step: each_step ? steps[k] : FaultStepPort, offset: 0};
          fault_job(cls, f, out);
          $display("keysel %0d, %s: %s: %s", index, fault_cases[cls].name, fault_text(f),
                   fault_verdict(out));
          fault_count(fault_cases[cls].name, fault_name(s), f, out);
          index++;
        end
      end
    end
    fault_phase_end();
    fault_report("select flips in the key steps", 1'b0);
  endtask

  // the width of every place against the value the campaign forces, and the groups drawn in the
  // compare steps by name
  initial begin
    int unsigned compare_groups;
    compare_groups = 0;
    for (int unsigned s = 0; s < FaultSignals; s++)
      if (fault_width(s) == 0 || fault_width(s) > FaultValueW)
        fail($sformatf("fault place %s is %0d bits wide", fault_name(s), fault_width(s)));
    for (int unsigned g = 0; g < FaultGroups; g++) compare_groups += fault_compares(g) != '0;
    if (compare_groups != 3)
      fail($sformatf("%0d place groups take their faults in the compare steps, not 3",
                     compare_groups));
  end
