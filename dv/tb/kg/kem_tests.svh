  // buffers of the encapsulation and decapsulation jobs, beside the keygen buffers of a region
  localparam longint unsigned KemOffCt = 64'h0400;
  localparam longint unsigned KemOffKey0 = 64'h6000;
  localparam longint unsigned KemOffKey1 = 64'h6100;
  localparam int unsigned KemJobBudget = 1000000;
  localparam int unsigned KemDecapsLimit = 75000;
  localparam int unsigned KemReseedWords = 24;
  localparam int unsigned KemDecapsWords = 4096;

  typedef struct {
    int unsigned ctx;
    int unsigned slot;
    int unsigned opcode;
    string set;
    string label;
    dpk_tb_block_t desc;
    dpk_tb_block_t param;
    longint unsigned ek;
    longint unsigned dk0;
    longint unsigned dk1;
    longint unsigned ct;
    longint unsigned key0;
    longint unsigned key1;
    int unsigned ek_len;
    int unsigned dk_len;
    int unsigned ct_len;
    int unsigned ct_fill;
    int unsigned key0_fill;
    int unsigned key1_fill;
    longint unsigned image_addr[$];
    logic [63:0] image_data[$];
    longint unsigned cpl_addr;
    int unsigned record_mark;
    int unsigned bus_mark;
    int unsigned wbeat_mark;
    longint unsigned doorbell;
    longint unsigned mem_doorbell;
  } kem_job_t;

  // outcome of one job as the tests compare it
  typedef struct {
    logic [255:0] key;
    longint unsigned cycles;
    int unsigned record_cycles;
    int unsigned entropy_words;
  } kem_result_t;

  // field offsets and lengths of a parameter block's layout
  function automatic int unsigned kem_s_bytes(input dpk_tb_block_t p);
    return (int'(p[0][15:0]) + 7) / 8;
  endfunction

  function automatic int unsigned kem_v_bytes(input dpk_tb_block_t p);
    return int'(p[0][47:32]) / 8;
  endfunction

  // ram requests by the instance names of the top, one row per port
  localparam int unsigned KemRamPorts = 13;
  typedef logic [KemRamPorts-1:0][17:0] kem_ram_trace_t;

  function automatic string kem_ram_port(int unsigned port);
    string names[KemRamPorts] = '{"u_coef0", "u_coef1", "u_dense lane 0", "u_dense lane 1",
                                  "u_dense lane 2", "u_dense lane 3", "u_acc0 read",
                                  "u_acc0 write", "u_acc1 read", "u_acc1 write", "u_scratch0",
                                  "u_scratch1", "u_ct"};
    return names[port];
  endfunction

  function automatic kem_ram_trace_t kem_ram_requests();
    kem_ram_trace_t t;
`ifdef DPK_NETLIST
    fail("RAM requests are not visible in a netlist");
    t = '0;
`else
    t[0] = {dut.u_coef0.cs_i, dut.u_coef0.we_i, 16'(dut.u_coef0.addr_i)};
    t[1] = {dut.u_coef1.cs_i, dut.u_coef1.we_i, 16'(dut.u_coef1.addr_i)};
    t[2] = {dut.g_dense[0].u_dense.cs_i, dut.g_dense[0].u_dense.we_i,
            16'(dut.g_dense[0].u_dense.addr_i)};
    t[3] = {dut.g_dense[1].u_dense.cs_i, dut.g_dense[1].u_dense.we_i,
            16'(dut.g_dense[1].u_dense.addr_i)};
    t[4] = {dut.g_dense[2].u_dense.cs_i, dut.g_dense[2].u_dense.we_i,
            16'(dut.g_dense[2].u_dense.addr_i)};
    t[5] = {dut.g_dense[3].u_dense.cs_i, dut.g_dense[3].u_dense.we_i,
            16'(dut.g_dense[3].u_dense.addr_i)};
    t[6] = {dut.u_acc0.rd_cs_i, 1'b0, 16'(dut.u_acc0.rd_addr_i)};
    t[7] = {dut.u_acc0.wr_cs_i, 1'b1, 16'(dut.u_acc0.wr_addr_i)};
    t[8] = {dut.u_acc1.rd_cs_i, 1'b0, 16'(dut.u_acc1.rd_addr_i)};
    t[9] = {dut.u_acc1.wr_cs_i, 1'b1, 16'(dut.u_acc1.wr_addr_i)};
    t[10] = {dut.u_scratch0.cs_i, dut.u_scratch0.we_i, 16'(dut.u_scratch0.addr_i)};
    t[11] = {dut.u_scratch1.cs_i, dut.u_scratch1.we_i, 16'(dut.u_scratch1.addr_i)};
    t[12] = {dut.u_ct.cs_i, dut.u_ct.we_i, 16'(dut.u_ct.addr_i)};
`endif
    return t;
  endfunction

  // trace from the doorbell to the record's write address, both cycles included, with the
  // multiplier enable of the sequencer's step in each cycle
  bit kem_trace_on = 1'b0;
  int unsigned kem_tamper_class = 0;
  kem_ram_trace_t kem_trace[$];
  bit kem_sweep[$];

  // write response of the last record, the first ID 0 response after its address because a
  // record waits for the responses of all of its job's writes
  bit kem_record_open = 1'b0;
  longint unsigned kem_record_done = 0;

  always @(posedge clk) begin
    if (rst_n && kem_record_open && m_axi_bvalid && m_axi_bready && m_axi_bid == 0) begin
      kem_record_done = cycle;
      kem_record_open = 1'b0;
    end
    if (rst_n && m_axi_awvalid && m_axi_awready && kg_is_cpl_slot(m_axi_awaddr)) begin
      kem_record_open = 1'b1;
      kem_record_done = 0;
    end
  end

  always @(posedge clk) begin
    if (kem_trace_on) begin
      kem_trace.push_back(kem_ram_requests());
`ifndef DPK_NETLIST
      kem_sweep.push_back(dut.u_seq.step_q.en[UnitMul]);
`endif
      if (m_axi_awvalid && m_axi_awready && kg_is_cpl_slot(m_axi_awaddr)) kem_trace_on = 1'b0;
    end
  end

  function automatic logic [63:0] kem_random_word();
    return mix64({$urandom, $urandom});
  endfunction

  // whole words of a buffer into the model's image
  function automatic void kem_image(inout kem_job_t job, input longint unsigned addr,
                                    input int unsigned bytes);
    for (int unsigned i = 0; i < span_of(bytes) / 8; i++) begin
      job.image_addr.push_back(addr + 8 * i);
      job.image_data.push_back(u_mem.store.read64(addr + 8 * i));
    end
  endfunction

  // descriptor and buffers of an encapsulation or decapsulation on a keygen's ek and dk
  // the hiding flag of every key-exchange descriptor that follows
  bit kem_hiding = 1'b0;

  function automatic kem_job_t kem_make(input kg_job_t keys, input int unsigned opcode,
                                        input int unsigned lanes_log2, input bit key_mem,
                                        input bit key_port, input string label);
    kem_job_t job;
    dpk_tb_desc_t d;
    job.ctx = keys.ctx;
    job.slot = fw_desc_tail[keys.ctx];
    job.opcode = opcode;
    job.set = keys.set;
    job.label = label;
    job.param = keys.param;
    job.ek = keys.ek;
    job.dk0 = opcode == OpDecaps ? keys.dk0 : 0;
    job.dk1 = opcode == OpDecaps ? keys.dk1 : 0;
    job.ct = region(keys.ctx) + KemOffCt;
    job.key0 = key_mem ? region(keys.ctx) + KemOffKey0 : 0;
    job.key1 = key_mem ? region(keys.ctx) + KemOffKey1 : 0;
    job.ek_len = job.param[13][47:32];
    job.dk_len = job.param[14][63:48];
    job.ct_len = job.param[15][63:48];
    d.opcode = opcode;
    d.flags = desc_flags(lanes_log2, kem_hiding, key_mem, key_port);
    d.tag = 32'h4B00_0000 | (opcode << 24) | (keys.ctx << 16) | (job.slot << 8) | (kg_fill & 8'hFF);
    d.addr[0] = region(keys.ctx) + OffParam + 128 * (job.slot % 32);
    d.addr[1] = job.ek;
    d.addr[2] = job.dk0;
    d.addr[3] = job.dk1;
    d.addr[4] = job.ct;
    d.addr[5] = job.key0;
    d.addr[6] = job.key1;
    job.desc = desc_block(d);
    return job;
  endfunction

  // outputs prefilled, inputs captured for the model, then the doorbell
  task automatic kem_post(inout kem_job_t job);
    int unsigned slot;
    u_mem.store.write_block(job.desc[1], job.param);
    kg_read_ranges.push_back('{job.desc[1], job.desc[1] + 128, 0});
    kg_read_ranges.push_back('{job.ek, job.ek + span_of(job.ek_len), 0});
    kem_image(job, job.ek, job.ek_len);
    if (job.opcode == OpEncaps) begin
      job.ct_fill = kg_prefill(job.ct, job.ct_len);
      kg_write_ranges.push_back('{job.ct, job.ct + span_of(job.ct_len), 0});
    end else begin
      kem_image(job, job.dk0, job.dk_len);
      kem_image(job, job.dk1, job.dk_len);
      kem_image(job, job.ct, job.ct_len);
      kg_read_ranges.push_back('{job.dk0, job.dk0 + span_of(job.dk_len), 0});
      kg_read_ranges.push_back('{job.dk1, job.dk1 + span_of(job.dk_len), 1});
      kg_read_ranges.push_back('{job.ct, job.ct + span_of(job.ct_len), 0});
    end
    if (job.key0 != 0) begin
      job.key0_fill = kg_prefill(job.key0, KeyBytes);
      job.key1_fill = kg_prefill(job.key1, KeyBytes);
      kg_write_ranges.push_back('{job.key0, job.key0 + KeyBytes, 0});
      kg_write_ranges.push_back('{job.key1, job.key1 + KeyBytes, 1});
    end
    u_key.cfg.beats.delete();
    job.cpl_addr = fw_cpl_base[job.ctx] + 16 * fw_cpl_head[job.ctx];
    job.record_mark = kg_records.size();
    job.bus_mark = u_mem.store.bursts.size();
    job.wbeat_mark = u_mem.store.wbeats.size();
    job.doorbell = cycle;
    job.mem_doorbell = u_mem.cycle;
    post(job.ctx, job.desc, slot, 1'b1);
    if (slot != job.slot) fail("descriptor slot bookkeeping");
  endtask

  function automatic string kem_what(input kem_job_t job);
    return $sformatf("%s %s %s on context %0d slot %0d", job.set,
                     job.opcode == OpEncaps ? "encaps" : "decaps", job.label, job.ctx, job.slot);
  endfunction

  // where a job stopped: its bursts by buffer, its entropy words and the unit enables
  function automatic string kem_buffer_name(input kem_job_t job, input longint unsigned addr);
    if (addr >= job.ek && addr < job.ek + span_of(job.ek_len)) return "ek";
    if (job.dk0 != 0 && addr >= job.dk0 && addr < job.dk0 + span_of(job.dk_len)) return "dk0";
    if (job.dk1 != 0 && addr >= job.dk1 && addr < job.dk1 + span_of(job.dk_len)) return "dk1";
    if (addr >= job.ct && addr < job.ct + span_of(job.ct_len)) return "ct";
    if (job.key0 != 0 && addr >= job.key0 && addr < job.key0 + KeyBytes) return "K0";
    if (job.key1 != 0 && addr >= job.key1 && addr < job.key1 + KeyBytes) return "K1";
    return "ring or parameters";
  endfunction

  function automatic void kem_stall_report(input kem_job_t job);
    for (int unsigned i = job.bus_mark; i < u_mem.store.bursts.size(); i++) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (i < job.bus_mark + 24 || i + 8 >= u_mem.store.bursts.size())
        $display("  +%0d %s %s 0x%08h id %0d %0d beats", b.cycle - job.mem_doorbell,
                 b.write ? "write" : "read", kem_buffer_name(job, b.addr), b.addr, b.id, b.beats);
    end
`ifndef DPK_NETLIST
    $display("  %0d bursts, %0d entropy words since the doorbell, unit enables %b, RAM chip select %b",
             u_mem.store.bursts.size() - job.bus_mark, kg_entropy.size() - kg_entropy_mark,
             dut.seq_all_unit_en, dut.ram_any_cs);
`else
    $display("  %0d bursts, %0d entropy words since the doorbell",
             u_mem.store.bursts.size() - job.bus_mark, kg_entropy.size() - kg_entropy_mark);
`endif
  endfunction

  // the scoreboard's view of an encapsulation or decapsulation
  function automatic sb_job_t kem_check_job(input kem_job_t job, input int unsigned status,
                                            input kg_record_t rec);
    sb_job_t check;
    check = sb_model_job(job.ctx, job.desc, job.param, job.slot, status, kem_what(job));
    check.entropy_cutoff = kg_entropy_cutoff;
    foreach (job.image_addr[i]) begin
      check.image_addr.push_back(job.image_addr[i]);
      check.image_data.push_back(job.image_data[i]);
    end
    for (int unsigned i = rec.entropy_start; i < rec.entropy_end; i++)
      check.entropy.push_back(kg_entropy[i]);
    if (job.opcode == OpEncaps) check.fill0[SbCt] = job.ct_fill;
    check.wbeat_mark = job.wbeat_mark;
    check.dump_label = $sformatf("%s %s %s %0d %0d", job.opcode == OpEncaps ? "encaps" : "decaps",
                                 job.set, job.label, job.ctx, job.slot);
    return check;
  endfunction

  // record found on the bus first, so that no register poll runs while the job does
  task automatic kem_collect(inout kem_job_t job, input int unsigned status,
                             output kg_record_t rec, output kem_result_t result);
    dpk_tb_cpl_t cpl;
    sb_job_t check;
    int index;
    index = -1;
    result = '{default: 0};
    rec = '{default: 0};
    while (index < 0) begin
      for (int i = job.record_mark; i < kg_records.size(); i++)
        if (kg_records[i].addr == job.cpl_addr) index = i;
      if (index >= 0) break;
      if (cycle - job.doorbell > KemJobBudget) begin
        fail($sformatf("%s: no record within %0d cycles", kem_what(job), KemJobBudget));
        kem_stall_report(job);
        // every later job would wait on the stuck one
        kem_finish();
      end
      @(posedge clk);
    end
    rec = kg_records[index];
    while (kem_record_done == 0) @(posedge clk);
    result.cycles = kem_record_done - job.doorbell;
    wait_cpl(job.ctx, cpl, 20000);
    kg_expect_zero_checked(job.cpl_addr);
    result.record_cycles = cpl.cycles;
    result.entropy_words = rec.entropy_end - rec.entropy_start;
    $display("%s: status %s, %0d cycles from the doorbell to the record's write response, %0d in the record, %0d entropy words",
             kem_what(job), status_name(cpl.status), result.cycles, cpl.cycles,
             result.entropy_words);
    check = kem_check_job(job, status, rec);
    check.doorbell_to_record = rec.cycle - job.doorbell;
    sb_check(check, cpl);
    result.key = check.key;
    kg_jobs_checked++;
  endtask

  // the old entry point, whose callers check the record themselves
  task automatic kem_score(input kem_job_t job, input dpk_tb_cpl_t cpl, input kg_record_t rec,
                           output logic [255:0] key);
    sb_job_t check;
    check = kem_check_job(job, StOk, rec);
    check.record_checked = 1'b1;
    check.dump_label = "";
    sb_check(check, cpl);
    key = check.key;
  endtask

  // key generation for the KEM jobs, checked as in the keygen tests
  task automatic kem_keygen(input int unsigned ctx, input string set, output kg_job_t keys);
    kg_record_t rec;
    kg_post(ctx, set, keys);
    kg_collect(keys, StOk, KgJobBudget, rec);
  endtask

  task automatic kem_run(input kg_job_t keys, input int unsigned opcode,
                         input int unsigned lanes_log2, input bit key_mem, input bit key_port,
                         input string label, output kem_job_t job, output kem_result_t result);
    kg_record_t rec;
    job = kem_make(keys, opcode, lanes_log2, key_mem, key_port, label);
    kem_post(job);
    kem_collect(job, StOk, rec, result);
  endtask

  // K from encapsulation equals K' from decapsulation
  function automatic void kem_expect_same_key(input string what, input kem_result_t encaps,
                                              input kem_result_t decaps);
    if (encaps.key !== decaps.key)
      fail($sformatf("%s: decapsulation gave 0x%064h, encapsulation 0x%064h", what, decaps.key,
                     encaps.key));
  endfunction

  // keygen, encapsulation and decapsulation for each parameter set, lanes and key delivery
  // varied over the sets
  task automatic test_kem_basic(input int unsigned group);
    string sets[$];
    kg_job_t keys;
    kem_job_t job;
    kem_result_t encaps;
    kem_result_t decaps;
    int unsigned ctx;
    kg_load_all();
    case (group)
      0: sets = '{"kg_param_hqc1", "kg_param_hqc1w", "kg_param_hqc3", "kg_param_hqc3w"};
      1: sets = '{"kg_param_hqc5"};
      default: sets = '{"kg_param_hqc5w"};
    endcase
    // a netlist run takes the first set alone
    if ($test$plusargs("first_set")) sets = sets[0:0];
    cycle_budget = 100000 + $size(sets) * (KgJobBudget + 2 * KemJobBudget);
    kg_jobs_expected = 3 * $size(sets);
    u_key.cfg.ready_pct = 50;
    foreach (sets[i]) begin
      ctx = group == 0 ? 1 + 4 * i : 12 + group;
      kg_open(ctx);
      kem_keygen(ctx, sets[i], keys);
      kem_run(keys, OpEncaps, i % 3, 1'b1, 1'b1, "valid", job, encaps);
      kem_run(keys, OpDecaps, (i + 1) % 3, i % 3 != 2, i % 3 != 1, "valid", job, decaps);
      kem_expect_same_key(sets[i], encaps, decaps);
    end
    kg_expect_idle(500, "after the last job");
  endtask

  // encapsulation and decapsulation at four lanes with the hiding sweep, at every parameter set
  task automatic test_kem_hiding();
    string sets[6] = '{"kg_param_hqc1", "kg_param_hqc1w", "kg_param_hqc3", "kg_param_hqc3w",
                       "kg_param_hqc5", "kg_param_hqc5w"};
    kg_job_t keys;
    kem_job_t job;
    kem_result_t encaps;
    kem_result_t decaps;
    kg_load_all();
    cycle_budget = 100000 + $size(sets) * (KgJobBudget + 2 * KemJobBudget);
    kg_jobs_expected = 3 * $size(sets);
    kem_hiding = 1'b1;
    u_key.cfg.ready_pct = 50;
    foreach (sets[i]) begin
      int unsigned ctx;
      ctx = 1 + 2 * i;
      kg_open(ctx);
      kem_keygen(ctx, sets[i], keys);
      kem_run(keys, OpEncaps, 2, 1'b1, 1'b1, "valid", job, encaps);
      kem_run(keys, OpDecaps, 2, 1'b1, 1'b1, "valid", job, decaps);
      kem_expect_same_key(sets[i], encaps, decaps);
    end
    kg_expect_idle(500, "after the last job");
  endtask

  // a slow memory keeps eight sixteen-beat reads in flight, and the jobs still match the model
  localparam int unsigned KemReadLatency = 40;

  task automatic test_kem_reads();
    kg_job_t keys;
    kem_job_t job;
    kem_result_t encaps;
    kem_result_t decaps;
    kg_load_all();
    cycle_budget = 100000 + KgJobBudget + 2 * KemJobBudget;
    kg_jobs_expected = 3;
    u_mem.read_latency = KemReadLatency;
    u_key.cfg.ready_pct = 50;
    kg_open(2);
    kem_keygen(2, "kg_param_hqc1", keys);
    kem_run(keys, OpEncaps, 2, 1'b1, 1'b1, "valid", job, encaps);
    kem_run(keys, OpDecaps, 2, 1'b1, 1'b1, "valid", job, decaps);
    kem_expect_same_key("kg_param_hqc1", encaps, decaps);
`ifndef DPK_NETLIST
    $display("sixteen-beat reads in flight at a read latency of %0d cycles: at most %0d",
             KemReadLatency, dut.u_dma.u_axi_chk.long_reads_most);
    if (dut.u_dma.u_axi_chk.long_reads_most < 8)
      fail($sformatf("at most %0d sixteen-beat reads in flight, 8 expected",
                     dut.u_dma.u_axi_chk.long_reads_most));
`else
    fail("the bus checker is not bound to a netlist");
`endif
    kg_expect_idle(500, "after the last job");
  endtask

  // ciphertext changes of the rejection tests
  localparam int unsigned KemTamperCases = 6;

  function automatic string kem_tamper_name(int unsigned tamper);
    string names[KemTamperCases] = '{"valid", "tamper_u_last_bit", "tamper_v_last_bit",
                                     "tamper_salt", "tamper_u_padding", "tamper_v_beyond_radius"};
    return names[tamper];
  endfunction

  function automatic void kem_flip(input longint unsigned addr, input int unsigned bit_index);
    u_mem.store.bytes[addr] = u_mem.store.read8(addr) ^ (8'h1 << bit_index);
  endfunction

  // the ciphertext buffer changed in place, at the offsets of the layout
  function automatic void kem_tamper(input kem_job_t job, input int unsigned tamper);
    longint unsigned u;
    longint unsigned v;
    longint unsigned salt;
    int unsigned n;
    int unsigned l;
    int unsigned radius_bytes;
    n = job.param[0][15:0];
    l = job.param[0][47:32];
    u = job.ct + job.param[15][15:0];
    v = job.ct + job.param[15][31:16];
    salt = job.ct + job.param[15][47:32];
    case (tamper)
      1: kem_flip(u + (n - 1) / 8, (n - 1) % 8);
      2: kem_flip(v + (l - 1) / 8, (l - 1) % 8);
      3: kem_flip(salt, 0);
      4: begin
        if (n % 8 == 0) fail("u has no padding bit at this n");
        kem_flip(u + n / 8, 7);
      end
      5: begin
        // random bits over the Reed-Muller blocks of the last delta + 4 symbols, message symbols
        // among them so that m' changes as well; a random block still decodes to its own symbol
        // one time in 256, so the margin of three keeps the pattern past the decoder's reach
        radius_bytes = (int'(job.param[2][23:16]) + 4) * 16 * int'(job.param[2][31:24]);
        for (int unsigned b = l / 8 - radius_bytes; b < l / 8; b++)
          u_mem.store.bytes[v+b] = u_mem.store.read8(v + b) ^ 8'($urandom_range(255, 1));
      end
      default: ;
    endcase
  endfunction

  typedef struct {
    longint unsigned offset;
    bit write;
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
  } kem_burst_t;

  // the ring slots and the parameter-block slot move from job to job, so their accesses are
  // listed at the base of their area
  function automatic void kem_bursts(input kem_job_t job, output kem_burst_t list[$]);
    list.delete();
    for (int unsigned i = job.bus_mark; i < u_mem.store.bursts.size(); i++) begin
      dpk_tb_bus_rec_t b;
      longint unsigned addr;
      b = u_mem.store.bursts[i];
      addr = b.addr;
      if (addr >= fw_desc_base[job.ctx] && addr < fw_desc_base[job.ctx] + 128 * fw_desc_size[job.ctx])
        addr = fw_desc_base[job.ctx] + addr % 128;
      if (addr >= fw_cpl_base[job.ctx] && addr < fw_cpl_base[job.ctx] + 16 * fw_cpl_size[job.ctx])
        addr = fw_cpl_base[job.ctx] + addr % 16;
      if (addr >= region(job.ctx) + OffParam && addr < region(job.ctx) + OffParam + 128 * 32)
        addr = region(job.ctx) + OffParam + addr % 128;
      list.push_back('{b.cycle - job.mem_doorbell, b.write, b.id, addr, b.beats});
    end
  endfunction

  // reset in the idle time between jobs, the scripted entropy source taking over while the block
  // is in reset, then the same context opened again at ring slot 0
  task automatic kem_restart(input int unsigned ctx, input logic [63:0] words[$]);
    reset_enter();
    repeat (4) @(negedge clk);
    kg_script_on = 1'b1;
    kg_script = words;
    reset_leave();
    repeat (3) @(posedge clk);
    reg_poll(RegStatus, 32'h8, 32'h0, 100000, "zeroization after reset");
    u_mem.cfg.zero_wait();
    kg_open(ctx);
  endtask

  // decapsulation of a valid ciphertext after a reset, on scripted entropy words, against the cycle
  // target: once at the reset value of RESEED_LIMIT, where the job's first reseed is its only one,
  // and once at a limit of 4,096 steps, where further reseeds fall inside the job
  localparam int unsigned KemCyclesShortLimit = 4096;

  task automatic kem_cycles_decaps(input int unsigned ctx, input kg_job_t keys,
                                   input kem_result_t encaps, input int unsigned reseed_limit);
    kem_job_t job;
    kem_result_t decaps;
    kg_record_t rec;
    logic [63:0] decaps_words[$];
    for (int i = 0; i < KemDecapsWords; i++) decaps_words.push_back(kem_random_word());
    kem_restart(ctx, decaps_words);
    if (reseed_limit != 0) reg_write(RegReseedLimit, reseed_limit);
    else reg_expect(RegReseedLimit, ResetReseedLimit, '1, "RESEED_LIMIT after reset");
    job = kem_make(keys, OpDecaps, 2, 1'b1, 1'b1, "valid");
    kem_post(job);
    kem_collect(job, StOk, rec, decaps);
    if (decaps.entropy_words >= KemDecapsWords)
      fail($sformatf("%s: the %0d scripted entropy words ran out", kem_what(job), KemDecapsWords));
    if (reseed_limit == 0 && decaps.entropy_words != KemReseedWords)
      fail($sformatf("%0d entropy words at the reset value of RESEED_LIMIT, %0d expected",
                     decaps.entropy_words, KemReseedWords));
    if (reseed_limit != 0 && decaps.entropy_words < 2 * KemReseedWords)
      fail($sformatf("%0d entropy words at a limit of %0d, so no reseed fell inside the decapsulation",
                     decaps.entropy_words, reseed_limit));

    kem_expect_same_key("valid ciphertext", encaps, decaps);
    $display("%s decapsulation at n = %0d, four lanes, zero wait, RESEED_LIMIT %0d: %0d cycles from the doorbell to the record's write response, %0d entropy words, limit %0d",
             keys.set, keys.n, reseed_limit == 0 ? ResetReseedLimit : reseed_limit, decaps.cycles,
             decaps.entropy_words, KemDecapsLimit);
    if (decaps.cycles > KemDecapsLimit)
      fail($sformatf("decapsulation took %0d cycles from the doorbell, the target is %0d",
                     decaps.cycles, KemDecapsLimit));
  endtask

  task automatic test_kem_cycles();
    kg_job_t keys;
    kem_job_t job;
    kem_result_t encaps;
    int unsigned ctx;
    kg_load_all();
    kg_load_std();
    cycle_budget = 100000 + 2 * KgJobBudget + 5 * (KemJobBudget + 100000);
    kg_jobs_expected = 7;
    u_mem.cfg.zero_wait();
    u_key.cfg.ready_pct = 100;
    ctx = 10;
    kg_open(ctx);

    kem_keygen(ctx, "kg_param_hqc1", keys);
    kem_run(keys, OpEncaps, 2, 1'b1, 1'b1, "valid", job, encaps);
    kem_cycles_decaps(ctx, keys, encaps, 0);
    kem_cycles_decaps(ctx, keys, encaps, KemCyclesShortLimit);

    // the standard's block at HQC-1, under the same limit
    kem_keygen(ctx, "kg_param_hqc1_std", keys);
    kem_run(keys, OpEncaps, 2, 1'b1, 1'b1, "valid", job, encaps);
    kem_cycles_decaps(ctx, keys, encaps, 0);
    kg_expect_idle(500, "after the last job");
  endtask

  // read beats per word of [addr, addr + bytes) since a bus mark
  function automatic void kem_read_counts(input int unsigned mark, input longint unsigned addr,
                                          input int unsigned bytes, output int unsigned counts[]);
    counts = new[span_of(bytes) / 8];
    foreach (counts[w]) counts[w] = 0;
    for (int unsigned i = mark; i < u_mem.store.bursts.size(); i++) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (b.write) continue;
      for (int unsigned beat = 0; beat < b.beats; beat++) begin
        longint unsigned at;
        at = b.addr + 8 * beat;
        if (at >= addr && at < addr + 8 * counts.size()) counts[(at-addr)/8]++;
      end
    end
  endfunction

  // reads each word must get, one per field that holds a byte of it
  function automatic void kem_field_words(inout int unsigned need[], input int unsigned offset,
                                          input int unsigned length);
    for (int unsigned w = offset / 8; w <= (offset + length - 1) / 8; w++) need[w]++;
  endfunction

  function automatic void kem_expect_reads(input string what, input int unsigned mark,
                                           input longint unsigned addr, input int unsigned need[]);
    int unsigned counts[];
    int unsigned errors;
    kem_read_counts(mark, addr, 8 * need.size(), counts);
    errors = 0;
    foreach (need[w]) begin
      if (counts[w] != need[w]) begin
        errors++;
        if (errors <= 4)
          fail($sformatf("%s word %0d read %0d times, expected %0d", what, w, counts[w], need[w]));
      end
    end
    if (errors > 4) fail($sformatf("%s: %0d words read a wrong number of times", what, errors));
  endfunction

  // first and last read burst since a mark that touches [lo, hi), -1 when none does
  function automatic void kem_read_span(input int unsigned mark, input longint unsigned lo,
                                        input longint unsigned hi, output int first,
                                        output int last);
    first = -1;
    last = -1;
    for (int unsigned i = mark; i < u_mem.store.bursts.size(); i++) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (b.write || b.addr >= hi || b.addr + 8 * b.beats <= lo) continue;
      if (first < 0) first = i;
      last = i;
    end
  endfunction

  // every read of one range ends before the first read of the next
  function automatic void kem_expect_read_order(input string what, input int unsigned mark,
                                                input longint unsigned lo[$],
                                                input longint unsigned hi[$],
                                                input string names[$]);
    int first[$];
    int last[$];
    foreach (lo[i]) begin
      int f;
      int l;
      kem_read_span(mark, lo[i], hi[i], f, l);
      if (f < 0) fail($sformatf("%s: %s never read", what, names[i]));
      first.push_back(f);
      last.push_back(l);
    end
    for (int i = 1; i < lo.size(); i++)
      if (first[i] >= 0 && last[i-1] >= first[i])
        fail($sformatf("%s: %s read in burst %0d, %s still in burst %0d", what, names[i],
                       first[i] - mark, names[i-1], last[i-1] - mark));
  endfunction

  // the words of the two ek fields in the order of H; a word shared by both fields counts for
  // both, which none of the layouts used here has
  function automatic void kem_expect_ek_order(input string what, input int unsigned mark,
                                              input dpk_tb_block_t p, input longint unsigned ek);
    longint unsigned lo[$];
    longint unsigned hi[$];
    string names[$];
    for (int position = 0; position < 2; position++) begin
      int unsigned offset;
      int unsigned length;
      if (p[12][3*position+:3] == 0) begin
        offset = p[13][15:0];
        length = p[13][53:48];
        names.push_back("seed_ek");
      end else begin
        offset = p[13][31:16];
        length = kem_s_bytes(p);
        names.push_back("s");
      end
      lo.push_back(ek + offset / 8 * 8);
      hi.push_back(ek + span_of(offset + length));
    end
    kem_expect_read_order(what, mark, lo, hi, names);
  endfunction

  // new words for a buffer, each written right after its last expected read
  longint unsigned kem_hook_addr[$];
  int unsigned kem_hook_need[$][];
  logic [63:0] kem_hook_words[$][];

  function automatic void kem_hook(input longint unsigned addr, input int unsigned need[]);
    logic [63:0] words[];
    words = new[need.size()];
    foreach (words[w]) words[w] = kem_random_word();
    u_mem.hook_add(addr, need, words);
    kem_hook_addr.push_back(addr);
    kem_hook_need.push_back(need);
    kem_hook_words.push_back(words);
  endfunction

  // every word that the job reads holds its new value afterwards, so the rewrites took place
  function automatic void kem_expect_rewritten(input string what);
    foreach (kem_hook_addr[h]) begin
      int unsigned missing;
      int unsigned rewritten;
      missing = 0;
      rewritten = 0;
      foreach (kem_hook_need[h][w]) begin
        if (kem_hook_need[h][w] == 0) continue;
        if (u_mem.store.read64(kem_hook_addr[h] + 8 * w) !== kem_hook_words[h][w]) missing++;
        else rewritten++;
      end
      if (missing != 0 || rewritten == 0)
        fail($sformatf("%s: buffer at 0x%08h has %0d words rewritten, %0d not", what,
                       kem_hook_addr[h], rewritten, missing));
    end
    kem_hook_addr.delete();
    kem_hook_need.delete();
    kem_hook_words.delete();
    u_mem.hooks.delete();
  endfunction

  // reads expected of each input buffer at a parameter block's layout
  function automatic void kem_need(input dpk_tb_block_t p, output int unsigned ek_need[],
                                   output int unsigned dk_need[], output int unsigned ct_need[]);
    int unsigned seed_bytes;
    seed_bytes = p[13][53:48];
    ek_need = new[span_of(p[13][47:32]) / 8];
    dk_need = new[span_of(p[14][63:48]) / 8];
    ct_need = new[span_of(p[15][63:48]) / 8];
    foreach (ek_need[w]) ek_need[w] = 0;
    foreach (dk_need[w]) dk_need[w] = 0;
    foreach (ct_need[w]) ct_need[w] = 1;
    kem_field_words(ek_need, p[13][15:0], seed_bytes);
    kem_field_words(ek_need, p[13][31:16], kem_s_bytes(p));
    kem_field_words(dk_need, p[14][15:0], seed_bytes);
    kem_field_words(dk_need, p[14][31:16], seed_bytes);
  endfunction

  // ek, dk and the ciphertext rewritten in memory right after the block has read them: the
  // results are those of the original buffers, and every word is read once per field it holds
  task automatic test_kem_once();
    string sets[2] = '{"kg_param_hqc1", "kg_param_hqc1_stress"};
    kg_job_t keys;
    kem_job_t job;
    kem_result_t encaps;
    kem_result_t decaps;
    int unsigned ek_need[];
    int unsigned dk_need[];
    int unsigned ct_need[];
    logic [63:0] ek_words[];
    kg_load_all();
    kg_add_layout("kg_param_hqc1", "kg_param_hqc1_stress");
    cycle_budget = 100000 + $size(sets) * (KgJobBudget + 2 * KemJobBudget);
    kg_jobs_expected = 3 * $size(sets);
    u_mem.cfg.backpressure(70);
    u_key.cfg.ready_pct = 30;
    foreach (sets[i]) begin
      int unsigned ctx;
      ctx = 3 + i;
      kg_open(ctx);
      kem_keygen(ctx, sets[i], keys);
      kem_need(keys.param, ek_need, dk_need, ct_need);
      ek_words = new[ek_need.size()];
      foreach (ek_words[w]) ek_words[w] = u_mem.store.read64(keys.ek + 8 * w);

      kem_hook(keys.ek, ek_need);
      job = kem_make(keys, OpEncaps, i, 1'b1, 1'b1, "valid");
      kem_post(job);
      begin
        kg_record_t rec;
        kem_collect(job, StOk, rec, encaps);
      end
      kem_expect_rewritten({sets[i], " encaps"});
      kem_expect_reads({sets[i], " encaps ek"}, job.bus_mark, keys.ek, ek_need);
      kem_expect_ek_order({sets[i], " encaps"}, job.bus_mark, keys.param, keys.ek);

      // the original ek again, then every input rewritten behind the reads
      foreach (ek_words[w]) u_mem.store.write64(keys.ek + 8 * w, ek_words[w]);
      kem_hook(keys.ek, ek_need);
      kem_hook(keys.dk0, dk_need);
      kem_hook(keys.dk1, dk_need);
      kem_hook(job.ct, ct_need);
      job = kem_make(keys, OpDecaps, i, 1'b1, 1'b1, "valid");
      kem_post(job);
      begin
        kg_record_t rec;
        kem_collect(job, StOk, rec, decaps);
      end
      kem_expect_rewritten({sets[i], " decaps"});
      kem_expect_reads({sets[i], " decaps ek"}, job.bus_mark, keys.ek, ek_need);
      kem_expect_reads({sets[i], " decaps dk share 0"}, job.bus_mark, keys.dk0, dk_need);
      kem_expect_reads({sets[i], " decaps dk share 1"}, job.bus_mark, keys.dk1, dk_need);
      kem_expect_reads({sets[i], " decaps ciphertext"}, job.bus_mark, job.ct, ct_need);
      kem_expect_ek_order({sets[i], " decaps"}, job.bus_mark, keys.param, keys.ek);
      kem_expect_read_order({sets[i], " decaps"}, job.bus_mark,
                            '{job.ct, keys.dk0, keys.dk1, keys.ek},
                            '{job.ct + span_of(job.ct_len), keys.dk0 + span_of(job.dk_len),
                              keys.dk1 + span_of(job.dk_len), keys.ek + span_of(job.ek_len)},
                            '{"the ciphertext", "dk share 0", "dk share 1", "ek"});
      kem_expect_same_key(sets[i], encaps, decaps);
    end
  endtask

  // encapsulation and decapsulation at the default, the stress and a random layout, on an ek
  // whose bits at and above n in the last byte of s are set: H(ek) takes them as read and the
  // products without them
  task automatic test_kem_layout();
    string sets[3] = '{"kg_param_hqc1", "kg_param_hqc1_stress", "kg_param_hqc1w_random"};
    kg_job_t keys;
    kem_job_t job;
    kem_result_t encaps;
    kem_result_t decaps;
    kg_load_all();
    kg_add_layout("kg_param_hqc1", "kg_param_hqc1_stress");
    kg_add_layout("kg_param_hqc1w", "kg_param_hqc1w_random", $urandom_range(32, 1));
    cycle_budget = 100000 + $size(sets) * (KgJobBudget + 2 * KemJobBudget);
    kg_jobs_expected = 4 * $size(sets);
    kg_check_gaps = 1'b1;
    u_mem.cfg.backpressure(80);
    foreach (sets[i]) begin
      int unsigned ctx;
      longint unsigned last;
      int unsigned n;
      ctx = 7 + i;
      kg_open(ctx);
      kem_keygen(ctx, sets[i], keys);
      n = keys.param[0][15:0];
      if (n % 8 == 0) fail({sets[i], ": s has no padding bits"});
      last = keys.ek + keys.param[13][31:16] + n / 8;
      u_mem.store.bytes[last] = u_mem.store.read8(last) | ~((8'h1 << (n % 8)) - 8'h1);
      kem_run(keys, OpEncaps, 0, 1'b1, 1'b0, "padded_s", job, encaps);
      kem_run(keys, OpDecaps, 0, 1'b1, 1'b0, "valid_padded_s", job, decaps);
      kem_expect_same_key(sets[i], encaps, decaps);

      // a rejected ciphertext, for J at this layout
      job = kem_make(keys, OpDecaps, 0, 1'b1, 1'b0, "tamper_salt");
      kem_tamper(job, 3);
      kem_post(job);
      begin
        kg_record_t rec;
        kem_collect(job, StOk, rec, decaps);
      end
      if (decaps.key === encaps.key) fail({sets[i], ": a changed salt returned K"});
    end
  endtask

  // every burst inside the buffers of a job with its share ID, then the common end checks
  task automatic kem_finish();
    foreach (u_mem.store.bursts[i]) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (b.write ? !kg_inside(kg_write_ranges, b) : !kg_inside(kg_read_ranges, b))
        fail($sformatf("%s burst of %0d beats at 0x%08h with ID %0d is outside the job buffers",
                       b.write ? "write" : "read", b.beats, b.addr, b.id));
    end
    if (kg_jobs_checked < kg_jobs_expected || kg_jobs_expected == 0)
      fail($sformatf("%0d of %0d jobs checked", kg_jobs_checked, kg_jobs_expected));
    finish_test();
  endtask
