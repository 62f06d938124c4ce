  // completion record writes seen on the write address channel
  typedef struct {
    longint unsigned addr;
    longint unsigned cycle;
    int unsigned entropy_start;
    int unsigned entropy_end;
    longint unsigned sweep_first;
    longint unsigned sweep_last;
    int unsigned sweep_entropy;
  } kg_record_t;

  logic [63:0] kg_entropy[$];
  longint unsigned kg_entropy_cycle[$];
  int unsigned kg_entropy_mark = 0;
  kg_record_t kg_records[$];

  // multiplier sweep of the job in progress, from the sequencer's unit enables
  longint unsigned kg_sweep_first = 0;
  longint unsigned kg_sweep_last = 0;
  int unsigned kg_sweep_entropy = 0;
  int unsigned kg_sweep_stall = 0;
  bit kg_sweep_now;

  // write beats with the cycle in which each was first offered
  typedef struct {
    longint unsigned offered;
    longint unsigned taken;
    logic [7:0] strb;
    logic [63:0] data;
  } kg_wbeat_t;

  kg_wbeat_t kg_wbeats[$];
  longint unsigned kg_w_offered = 0;
  bit kg_w_waiting = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || !m_axi_wvalid) begin
      kg_w_waiting = 1'b0;
    end else begin
      if (!kg_w_waiting) kg_w_offered = cycle;
      kg_w_waiting = !m_axi_wready;
      if (m_axi_wready) kg_wbeats.push_back('{kg_w_offered, cycle, m_axi_wstrb, m_axi_wdata});
    end
  end

  // first error response on the write channel since the test cleared it
  longint unsigned kg_write_error = 0;

  // write bursts with the cycle of their address handshake
  longint unsigned kg_aw_addr[$];
  longint unsigned kg_aw_cycle[$];

  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready) begin
      kg_aw_addr.push_back(m_axi_awaddr);
      kg_aw_cycle.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_axi_bvalid && m_axi_bready && m_axi_bresp[1] && kg_write_error == 0)
      kg_write_error = cycle;
  end

  function automatic bit kg_is_cpl_slot(longint unsigned addr);
    for (int c = 0; c < NumCtx; c++)
      if (fw_cpl_size[c] != 0 && addr >= fw_cpl_base[c] && addr < fw_cpl_base[c] + 16 * fw_cpl_size[c])
        return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kg_entropy_mark = kg_entropy.size();
      kg_sweep_first = 0;
      kg_sweep_last = 0;
      kg_sweep_entropy = 0;
    end else begin
      // the zeroization after reset enables the multiplier too, so a job's sweep counts only
      // once the job's first reseed is in; further reseeds are rare at the reset RESEED_LIMIT
      if (entropy_valid && entropy_ready && kg_entropy.size() == kg_entropy_mark) begin
        kg_sweep_first = 0;
        kg_sweep_last = 0;
        kg_sweep_entropy = 0;
      end
`ifndef DPK_NETLIST
      kg_sweep_now = (dut.seq_all_unit_en[UnitMul] === 1'b1)
          && kg_entropy.size() >= kg_entropy_mark + PrngSeedWords;
`else
      kg_sweep_now = 1'b0;
`endif
      if (kg_sweep_now) begin
        if (kg_sweep_first == 0) kg_sweep_first = cycle;
        kg_sweep_last = cycle;
      end
      if (entropy_valid && entropy_ready) begin
        kg_entropy.push_back(entropy_data);
        kg_entropy_cycle.push_back(cycle);
        if (kg_sweep_first != 0) kg_sweep_entropy++;
      end
      if (kg_sweep_now && entropy_ready && !entropy_valid) kg_sweep_stall++;

      if (m_axi_awvalid && m_axi_awready && kg_is_cpl_slot(m_axi_awaddr)) begin
        kg_record_t r;
        r.addr = m_axi_awaddr;
        r.cycle = cycle;
        r.entropy_start = kg_entropy_mark;
        r.entropy_end = kg_entropy.size();
        r.sweep_first = kg_sweep_first;
        r.sweep_last = kg_sweep_last;
        r.sweep_entropy = kg_sweep_entropy;
        kg_records.push_back(r);
        kg_entropy_mark = kg_entropy.size();
        kg_sweep_first = 0;
        kg_sweep_last = 0;
        kg_sweep_entropy = 0;
      end
    end
  end

  // sweep in progress, for tests that act in its middle
`ifndef DPK_NETLIST
  task automatic kg_wait_sweep(input int unsigned delay, input int unsigned budget);
    longint unsigned start;
    start = cycle;
    while (dut.seq_all_unit_en[UnitMul] !== 1'b1 || kg_entropy.size() < kg_entropy_mark + 40) begin
      @(posedge clk);
      if (cycle - start > budget) begin
        fail($sformatf("multiplier sweep not seen within %0d cycles", budget));
        return;
      end
    end
    repeat (delay) @(posedge clk);
    if (dut.seq_all_unit_en[UnitMul] !== 1'b1)
      fail($sformatf("multiplier sweep over within %0d cycles of its start", delay));
  endtask

  // no RAM chip select and no unit enable while idle
  task automatic kg_expect_idle(input int unsigned cycles, input string what);
    int unsigned busy_cycles;
    busy_cycles = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (dut.ram_any_cs !== 1'b0 || dut.seq_all_unit_en !== '0) busy_cycles++;
    end
    if (busy_cycles != 0)
      fail($sformatf("%s: RAM chip select or unit enables active in %0d of %0d idle cycles", what,
                     busy_cycles, cycles));
  endtask
`else
  // a netlist run sees the ports alone, so the idle check waits without looking inside
  task automatic kg_wait_sweep(input int unsigned delay, input int unsigned budget);
    fail("the multiplier sweep is not visible in a netlist");
  endtask

  task automatic kg_expect_idle(input int unsigned cycles, input string what);
    repeat (cycles) @(posedge clk);
  endtask
`endif

  // known-answer jobs as the ports show them: the descriptor and parameter block as fetched, the
  // reads of the supplied buffers, the record, and the register writes that land in between
  localparam int unsigned KatReadOther = 0;
  localparam int unsigned KatReadDesc = 1;
  localparam int unsigned KatReadParam = 2;
  localparam int unsigned KatReadSupplied = 3;

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    int unsigned beat;
    int unsigned kind;
  } kat_read_t;

  kat_read_t kat_reads[2][$];
  dpk_tb_block_t kat_fetched_desc;
  dpk_tb_block_t kat_fetched_param;
  int unsigned kat_ctx = 0;
  int unsigned kat_param_words = 0;
  bit kat_job_open = 1'b0;
  bit kat_job_supplied = 1'b0;
  bit kat_job_started = 1'b0;
  bit kat_job_ka = 1'b0;

  // supplied reads of the open job, counted in beats
  int unsigned kat_supplied_expected = 0;
  int unsigned kat_supplied_beats = 0;
  bit kat_supplied_open = 1'b0;
  longint unsigned kat_supplied_first = 0;
  longint unsigned kat_supplied_last = 0;

  // KA_CTRL as the register port has set it
  logic [31:0] kat_ka_ctrl = '0;

  // one-cycle events, read by the cover points and the known-answer tests
  logic kat_start_event = 1'b0;
  logic kat_record_event = 1'b0;
  logic [63:0] kat_record_w0 = '0;
  logic [7:0] kat_record_opcode = '0;
  logic kat_record_flag = 1'b0;
  logic kat_record_ka = 1'b0;
  logic kat_record_ks_std = 1'b0;
  logic kat_lock_event = 1'b0;
  logic kat_abort_event = 1'b0;
  logic kat_alarm_event = 1'b0;
  longint unsigned kat_abort_cycle = 0;
  longint unsigned kat_alarm_cycle = 0;

  logic kat_alarm_q = 1'b0;
  bit kat_aw_seen = 1'b0;
  bit kat_w_seen = 1'b0;
  logic [11:0] kat_aw_addr;
  logic [31:0] kat_w_data;
  logic [3:0] kat_w_strb;
  int unsigned kat_wbeat_index = 0;

  function automatic int kat_ring_owner(longint unsigned addr);
    for (int unsigned c = 0; c < NumCtx; c++)
      if (fw_desc_size[c] != 0 && addr >= fw_desc_base[c]
          && addr < fw_desc_base[c] + 128 * fw_desc_size[c])
        return c;
    return -1;
  endfunction

  function automatic bit kat_within(longint unsigned addr, int unsigned beats,
                                    longint unsigned base, int unsigned bytes);
    return addr >= base && addr + 8 * beats <= base + span_of(bytes);
  endfunction

  // the buffers a supplied job reads for its inputs
  function automatic bit kat_supplied_read(longint unsigned addr, int unsigned beats);
    if (!kat_job_supplied || kat_param_words < 16) return 1'b0;
    if (kat_fetched_desc[0][7:0] == OpKeygen)
      return kat_within(addr, beats, kat_fetched_desc[3], kat_fetched_param[14][63:48])
          || kat_within(addr, beats, kat_fetched_desc[4], kat_fetched_param[14][63:48]);
    if (kat_fetched_desc[0][7:0] == OpEncaps)
      return kat_within(addr, beats, kat_fetched_desc[3], kat_fetched_param[2][15:8])
          || kat_within(addr, beats, kat_fetched_desc[4], kat_fetched_param[2][15:8])
          || kat_within(addr, beats, kat_fetched_desc[8], kat_fetched_param[13][60:56]);
    return 1'b0;
  endfunction

  function automatic int unsigned kat_supplied_words();
    int unsigned words;
    if (kat_fetched_desc[0][7:0] == OpEncaps)
      return 2 * ((kat_fetched_param[2][15:8] + 7) / 8) + (kat_fetched_param[13][60:56] + 7) / 8;
    words = words_holding(kat_fetched_param[14][47:32], kat_fetched_param[13][53:48]);
    if (!kat_fetched_param[2][48])
      words += words_holding(kat_fetched_param[14][31:16], sigma_length(kat_fetched_param));
    return 2 * words;
  endfunction

  function automatic void kat_reg_written(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    if (addr[11:2] == KaCtrlAddr[11:2]) begin
      if (!kat_ka_ctrl[KaCtrlLockBit] && strb[3] && data[KaCtrlLockBit] && kat_job_open
          && kat_job_supplied && kat_job_started)
        kat_lock_event = 1'b1;
      if (!kat_ka_ctrl[KaCtrlLockBit])
        for (int b = 0; b < 4; b++)
          if (strb[b]) kat_ka_ctrl[8*b+:8] = data[8*b+:8] & KaCtrlMask[8*b+:8];
    end
    if (addr == ctx_reg(kat_ctx, CtxCtrl) && strb[0] && data[1] && kat_supplied_open) begin
      kat_abort_event = 1'b1;
      kat_abort_cycle = cycle;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (kat_reads[i]) kat_reads[i].delete();
      kat_job_open = 1'b0;
      kat_job_started = 1'b0;
      kat_supplied_open = 1'b0;
      kat_ka_ctrl = '0;
      kat_aw_seen = 1'b0;
      kat_w_seen = 1'b0;
      kat_start_event = 1'b0;
      kat_record_event = 1'b0;
      kat_lock_event = 1'b0;
      kat_abort_event = 1'b0;
      kat_alarm_event = 1'b0;
      kat_alarm_q = 1'b0;
    end else begin
      kat_start_event = 1'b0;
      kat_record_event = 1'b0;
      kat_lock_event = 1'b0;
      kat_abort_event = 1'b0;
      kat_alarm_event = 1'b0;

      // register writes take effect once both halves are in
      if (s_axil_awvalid && s_axil_awready) begin
        kat_aw_seen = 1'b1;
        kat_aw_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        kat_w_seen = 1'b1;
        kat_w_data = s_axil_wdata;
        kat_w_strb = s_axil_wstrb;
      end
      if (kat_aw_seen && kat_w_seen) begin
        kat_reg_written(kat_aw_addr, kat_w_data, kat_w_strb);
        kat_aw_seen = 1'b0;
        kat_w_seen = 1'b0;
      end

      if (alarm && !kat_alarm_q && kat_supplied_open) begin
        kat_alarm_event = 1'b1;
        kat_alarm_cycle = cycle;
      end
      kat_alarm_q = alarm;

      // read bursts by ID, each beat placed by its burst's address
      if (m_axi_arvalid && m_axi_arready && m_axi_arid < 2) begin
        kat_read_t r;
        int owner;
        r.addr = m_axi_araddr;
        r.beats = m_axi_arlen + 1;
        r.beat = 0;
        r.kind = KatReadOther;
        owner = kat_ring_owner(m_axi_araddr);
        if (m_axi_arid == 0 && r.beats == 16 && owner >= 0) begin
          r.kind = KatReadDesc;
          kat_ctx = owner;
        end else if (kat_job_open && m_axi_arid == 0 && r.addr >= kat_fetched_desc[1]
                     && r.addr + 8 * r.beats <= kat_fetched_desc[1] + 128) begin
          r.kind = KatReadParam;
        end else if (kat_job_open && kat_supplied_read(r.addr, r.beats)) begin
          r.kind = KatReadSupplied;
          if (kat_supplied_first == 0) begin
            kat_supplied_first = cycle;
            kat_supplied_open = 1'b1;
          end
        end
        kat_reads[m_axi_arid].push_back(r);
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rid < 2 && kat_reads[m_axi_rid].size() != 0) begin
        kat_read_t r;
        longint unsigned addr;
        r = kat_reads[m_axi_rid][0];
        addr = r.addr + 8 * r.beat;
        case (r.kind)
          KatReadDesc: begin
            kat_fetched_desc[r.beat] = m_axi_rdata;
            if (r.beat == 15) begin
              kat_job_open = 1'b1;
              kat_job_started = 1'b0;
              kat_job_supplied = kat_fetched_desc[0][8+DescSuppliedBit];
              kat_job_ka = kat_ka_ctrl[kat_ctx];
              kat_param_words = 0;
              kat_supplied_expected = 0;
              kat_supplied_beats = 0;
              kat_supplied_first = 0;
              kat_supplied_last = 0;
              kat_supplied_open = 1'b0;
            end
          end
          KatReadParam: begin
            kat_fetched_param[(addr-kat_fetched_desc[1])/8] = m_axi_rdata;
            kat_param_words++;
            if (kat_param_words == 16 && kat_job_supplied)
              kat_supplied_expected = kat_supplied_words();
          end
          KatReadSupplied: begin
            kat_supplied_beats++;
            if (kat_supplied_beats == kat_supplied_expected) begin
              kat_supplied_open = 1'b0;
              kat_supplied_last = cycle;
            end
          end
          default: ;
        endcase
        r.beat++;
        if (m_axi_rlast) void'(kat_reads[m_axi_rid].pop_front());
        else kat_reads[m_axi_rid][0] = r;
      end

      // a job that passes admission starts with its reseed
      if (kat_job_open && !kat_job_started && kat_param_words == 16 && entropy_valid
          && entropy_ready) begin
        kat_job_started = 1'b1;
        kat_start_event = 1'b1;
      end

      // record word 0 as the memory takes it
      if (u_mem.store.wbeats.size() < kat_wbeat_index) kat_wbeat_index = 0;
      while (kat_wbeat_index < u_mem.store.wbeats.size()) begin
        dpk_tb_wbeat_t w;
        w = u_mem.store.wbeats[kat_wbeat_index];
        kat_wbeat_index++;
        if (w.id == 0 && kg_is_cpl_slot(w.addr) && w.addr % 16 == 0 && kat_job_open) begin
          kat_record_event = 1'b1;
          kat_record_w0 = w.data;
          kat_record_opcode = kat_fetched_desc[0][7:0];
          kat_record_flag = kat_job_supplied;
          kat_record_ka = kat_job_ka;
          kat_record_ks_std = kat_param_words == 16 && kat_fetched_param[2][48];
          kat_job_open = 1'b0;
          kat_supplied_open = 1'b0;
        end
      end
    end
  end

  // the known-answer tests come ahead of this file, so they read the monitor through these
  function automatic longint unsigned kat_reads_first();
    return kat_supplied_first;
  endfunction

  function automatic longint unsigned kat_reads_last();
    return kat_supplied_last;
  endfunction

  function automatic void kat_forget_reads();
    kat_supplied_first = 0;
    kat_supplied_last = 0;
  endfunction

  function automatic bit kat_running();
    return kat_job_open && kat_job_started;
  endfunction

  function automatic longint unsigned kat_cause_cycle(input bit alarm_cause);
    return alarm_cause ? kat_alarm_cycle : kat_abort_cycle;
  endfunction
