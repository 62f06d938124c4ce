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
