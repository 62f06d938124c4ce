  // outputs that must stay low in reset and until the block has left it
  bit port_watch = 1'b0;
  int unsigned port_since = 0;
  always @(posedge clk) begin
    if (!rst_n) port_since <= 0;
    else if (port_since < 3) port_since <= port_since + 1;
    if (port_watch && (!rst_n || port_since < 2)
        && (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || entropy_ready || key_valid))
      fail($sformatf("in reset: awvalid %b wvalid %b arvalid %b entropy ready %b key valid %b",
                     m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, entropy_ready, key_valid));
  end

  // the first entropy word offered after each release
  logic [63:0] first_offer;
  bit first_offer_seen;
  always @(posedge clk) begin
    if (!rst_n) first_offer_seen <= 1'b0;
    else if (entropy_valid && !first_offer_seen) begin
      first_offer <= entropy_data;
      first_offer_seen <= 1'b1;
    end
  end

  // Register port responses taken, so that a cut access shows in two-state simulation as well. The
  // driver leaves the response of a cut access at X, which Verilator holds as OKAY, and a
  // comparison with an X constant never matches there.
  int unsigned axil_responses = 0;
  always @(posedge clk)
    if (rst_n && ((s_axil_bvalid && s_axil_bready) || (s_axil_rvalid && s_axil_rready)))
      axil_responses++;

  // reset pulse now, with every model ready to act in the first cycle after it
  task automatic pulse_reset(input string what);
    int unsigned resets;
    logic [31:0] data;
    logic [1:0] resp;
    resets = reset_count;
    u_key.cfg.ready_in_reset = 1'b1;
    u_key.cfg.hold = 1'b0;
    u_entropy.cfg.valid_pct = 100;
    u_entropy.cfg.valid_in_reset = 1'b1;
    // two cycles at least, so that the register driver has given up a cut access before the
    // first access after the release is queued behind it
    reset_len = $urandom_range(6, 2);
    reset_at = cycle + 1;
    wait (rst_n == 1'b0);
    u_axil.ready_pct = 100;
    u_mem.cfg.zero_wait();
    wait (rst_n == 1'b1);

    // a read on the register port in the first cycle
    u_axil.read32(RegId, data, resp, 1'b1);
    if (resp !== RespOkay || data !== BlockId)
      fail($sformatf("%s: first read after reset: resp %b data 0x%08h", what, resp, data));
    u_key.cfg.ready_in_reset = 1'b0;
    u_entropy.cfg.valid_in_reset = 1'b0;
    if (u_mem.outstanding() != 0) fail($sformatf("%s: memory transactions kept over reset", what));
    if (key_valid) fail($sformatf("%s: key valid after reset", what));
    if (reset_count != resets + 1) fail($sformatf("%s: reset not seen", what));
  endtask

  // a keygen after reset runs in full, on the entropy word offered in the first cycle
  task automatic keygen_after_reset(input int unsigned ctx, input string what);
    int unsigned mark;
    int unsigned entropy_mark;
    mark = bus_mark();
    entropy_mark = u_entropy.cfg.taken.size();
    put_param(ctx, 0, param_small);
    ctx_open(ctx, 8, 8);
    fair_reset();
    admission_watch = 1'b1;
    post_slot_job(ctx, OpKeygen, 0, 0, 0, 0, 32'hF500_0000 + ctx, StOk);
    finish_job(0, {what, ": keygen after reset"});
    if (u_entropy.cfg.taken.size() <= entropy_mark)
      fail($sformatf("%s: no entropy taken after reset", what));
    else if (u_entropy.cfg.taken[entropy_mark] !== first_offer)
      fail($sformatf("%s: first entropy word taken 0x%016h, offered 0x%016h in the first cycle",
                     what, u_entropy.cfg.taken[entropy_mark], first_offer));
    for (int unsigned i = mark; i < bus_mark(); i++) begin
      if (u_mem.store.bursts[i].addr < region(ctx)
          || u_mem.store.bursts[i].addr >= region(ctx) + RegionBytes)
        fail($sformatf("%s: burst at 0x%08h after reset", what, u_mem.store.bursts[i].addr));
    end
    admission_watch = 1'b0;
  endtask

  // a reset in the middle of traffic on each port in turn
  task automatic test_reset_ports();
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned start;
    cycle_budget = 1500000;
    load_cases();
    port_watch = 1'b1;

    // register port: a write accepted and its response held, then a read held the same way
    for (int unsigned round = 0; round < 2; round++) begin
      logic [1:0] cut_resp;
      int unsigned responses;
      u_axil.ready_pct = 0;
      responses = axil_responses;
      fork
        if (round == 0) u_axil.write32(RegReseedLimit, 32'h0000_0123, cut_resp);
        else u_axil.read32(RegReseedLimit, data, cut_resp);
      join_none
      start = cycle;
      while (!(round == 0 ? s_axil_bvalid : s_axil_rvalid) && cycle - start < 1000) @(posedge clk);
      if (cycle - start >= 1000) fail("register port: no response offered");
      wait_cycles(3);
      pulse_reset(round == 0 ? "write response held" : "read data held");
      wait fork;
`ifndef VERILATOR
      if (cut_resp !== 2'bxx)
        fail($sformatf("register port: access of round %0d not cut by the reset, response %b", round,
                       cut_resp));
`endif
      // the first read after the release is the only response since the cut access
      if (axil_responses != responses + 1)
        fail($sformatf("register port: %0d responses taken since the access of round %0d, 1 expected",
                       axil_responses - responses, round));
      wait_cycles(3);
      if (s_axil_bvalid || s_axil_rvalid) fail("register port: response after reset");
      reg_expect(RegReseedLimit, ResetReseedLimit, '1, "RESEED_LIMIT after reset");
      reg_poll(RegStatus, 32'h8, 32'h0, 40000, "zeroization after reset");
      keygen_after_reset(round, "register port");
    end

    // memory port: a reset with write bursts of a keygen outstanding
    put_param(2, 0, param_small);
    ctx_open(2, 8, 8);
    u_mem.cfg.backpressure(60);
    post_slot_job(2, OpKeygen, 0, 0, 0, 0, 32'hF502_0000, StOk);
    start = cycle;
    while (!m_axi_wvalid && cycle - start < 300000) @(posedge clk);
    wait_cycles($urandom_range(8));
    if (u_mem.outstanding() == 0) fail("memory port: no burst outstanding at the reset");
    pulse_reset("memory port");
    reg_poll(RegStatus, 32'h8, 32'h0, 40000, "zeroization after reset");
    keygen_after_reset(3, "memory port");

    // entropy port: a reset during the reseed with a word on offer
    put_param(4, 0, param_small);
    ctx_open(4, 8, 8);
    u_entropy.cfg.valid_pct = 40;
    post_slot_job(4, OpKeygen, 0, 0, 0, 0, 32'hF504_0000, StOk);
    start = cycle;
    while (!entropy_ready && cycle - start < 300000) @(posedge clk);
    wait_cycles(5);
    while (!(entropy_valid && !entropy_ready) && cycle - start < 300000) @(posedge clk);
    if (!entropy_valid) fail("entropy port: no word on offer");
    pulse_reset("entropy port");
    reg_poll(RegStatus, 32'h8, 32'h0, 40000, "zeroization after reset");
    keygen_after_reset(5, "entropy port");

    // key port: a reset with share 0 on offer
    begin
      put_param(6, 0, param_small);
      ctx_open(6, 8, 8);
      fair_reset();
      admission_watch = 1'b1;
      post_slot_job(6, OpKeygen, 0, 0, 0, 0, 32'hF506_0000, StOk);
      finish_job(0, "keygen before the key port reset");
      u_key.cfg.hold = 1'b1;
      post_slot_job(6, OpEncaps, 1, 0, 0, desc_flags(0, 1'b0, 1'b0, 1'b1), 32'hF506_0001, StOk);
      start = cycle;
      while (!key_valid && cycle - start < 300000) @(posedge clk);
      if (!key_valid) fail("key port: no beat offered");
      wait_cycles(5);
      u_key.cfg.allow_withdraw = 1'b1;
      pulse_reset("key port");
      u_key.cfg.allow_withdraw = 1'b0;
      reg_poll(RegStatus, 32'h8, 32'h0, 40000, "zeroization after reset");
      keygen_after_reset(7, "key port");
    end
    port_watch = 1'b0;
  endtask
