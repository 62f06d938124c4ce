`ifndef DPK_NETLIST
  localparam int unsigned EdgeCtx = 1;
  localparam int unsigned EdgeHigh = 30;
  localparam int unsigned EdgePast = 8;
  localparam int unsigned EdgeMaxRise = 400;
  localparam int unsigned EdgeQuiet = 300;
  localparam int unsigned EdgeBudget = 200000;
  localparam int unsigned EdgeLatchLimit = 20;
  // rising edges from a beat's R handshake to its arrival past the read buffer
  localparam int unsigned EdgeArrival = 4;

  // outcome of a descriptor met by an alarm
  localparam int unsigned EdgeStays = 0;
  localparam int unsigned EdgeConsumed = 1;
  localparam int unsigned EdgeEither = 2;

  // descriptor fetches of the watched ring, by bus handshakes
  typedef struct {
    longint unsigned request;
    longint unsigned last;
    int unsigned beats;
    int unsigned entropy_mark;
    int unsigned key_mark;
  } edge_fetch_t;

  bit edge_watch = 1'b0;
  edge_fetch_t edge_fetches[$];
  bit edge_fetch_open = 1'b0;
  bit edge_job_open = 1'b0;
  int unsigned edge_writes = 0;
  longint unsigned edge_write_cycle = 0;

  // alarm_i as the rising edges sample it, and pulses that no rising edge saw
  logic edge_alarm_q = 1'b0;
  bit edge_alarm_sampled = 1'b0;
  int unsigned edge_pulses = 0;
  int unsigned edge_pulses_seen = 0;

  // one-cycle events for the cover points
  logic edge_before_request_event = 1'b0;
  logic edge_in_fetch_event = 1'b0;
  logic edge_after_fetch_event = 1'b0;
  logic edge_pulse_idle_event = 1'b0;
  logic edge_pulse_job_event = 1'b0;

  always @(posedge alarm) edge_alarm_sampled = 1'b0;

  always @(negedge alarm) if (!edge_alarm_sampled) edge_pulses++;

  always @(posedge clk) begin
    logic rise;
    edge_before_request_event = 1'b0;
    edge_in_fetch_event = 1'b0;
    edge_after_fetch_event = 1'b0;
    edge_pulse_idle_event = 1'b0;
    edge_pulse_job_event = 1'b0;
    if (alarm) edge_alarm_sampled = 1'b1;
    rise = alarm && !edge_alarm_q;
    edge_alarm_q = alarm;
    if (edge_watch && rst_n) begin
      // rise against the doorbell and the fetch
      if (rise && !edge_fetch_open && !edge_job_open && edge_write_cycle + 3 >= cycle)
        edge_before_request_event = 1'b1;
      if (rise && edge_fetch_open) edge_in_fetch_event = 1'b1;
      if (rise && edge_job_open && edge_fetches.size() != 0
          && cycle >= edge_fetches[$].last + 5 && cycle <= edge_fetches[$].last + 51)
        edge_after_fetch_event = 1'b1;
      if (edge_pulses != edge_pulses_seen) begin
        edge_pulse_idle_event = !edge_job_open && !edge_fetch_open;
        edge_pulse_job_event = edge_job_open;
        edge_pulses_seen = edge_pulses;
      end

      if (s_axil_bvalid && s_axil_bready) begin
        edge_writes++;
        edge_write_cycle = cycle;
      end

      // descriptor beats come back in order on ID 0
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == 0 && edge_fetch_open) begin
        edge_fetches[$].beats++;
        if (m_axi_rlast) begin
          edge_fetches[$].last = cycle;
          edge_fetch_open = 1'b0;
          edge_job_open = edge_fetches[$].beats == 16;
        end
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 0 && m_axi_arlen == 15
          && m_axi_araddr >= fw_desc_base[EdgeCtx]
          && m_axi_araddr < fw_desc_base[EdgeCtx] + 128 * fw_desc_size[EdgeCtx]) begin
        edge_fetches.push_back('{cycle, 0, 0, u_entropy.cfg.taken.size(), u_key.cfg.beats.size()});
        edge_fetch_open = 1'b1;
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= fw_cpl_base[EdgeCtx]
          && m_axi_awaddr < fw_cpl_base[EdgeCtx] + 16 * fw_cpl_size[EdgeCtx])
        edge_job_open = 1'b0;
    end
  end

  function automatic string edge_outcome_name(input int unsigned outcome);
    case (outcome)
      EdgeStays: return "left in the ring";
      EdgeConsumed: return "taken with an ALARM record";
      default: return "either";
    endcase
  endfunction

  // context, parameter block and the job buffers of the watched ring
  dpk_tb_param_t edge_param;
  int unsigned edge_tag = 32'hAE00_0000;

  task automatic edge_setup(input string file);
    dpk_tb_block_t block;
    load_cases();
    load_param(file, edge_param, block);
    edge_watch = 1'b1;
    edge_fetches.delete();
    edge_fetch_open = 1'b0;
    edge_job_open = 1'b0;
    reg_poll(RegStatus, 32'hF, 32'h0, 20000, "zeroization after reset");
    put_param(EdgeCtx, 0, edge_param);
    ctx_open(EdgeCtx, 4, 8);
  endtask

  // a key generation on the ring, its doorbell left to the caller
  task automatic edge_post(output dpk_tb_block_t desc, output int unsigned index);
    edge_tag++;
    desc = desc_block(job_desc(EdgeCtx, OpKeygen, edge_tag));
    post(EdgeCtx, desc, index, 1'b0);
  endtask

  // the next record of the ring; a job that completes OK also runs in the model
  task automatic edge_record(input dpk_tb_block_t desc, input int unsigned index,
                             input int unsigned status, input string what,
                             output dpk_tb_cpl_t cpl);
    sb_job_t job;
    wait_cpl(EdgeCtx, cpl, EdgeBudget);
    job = sb_model_job(EdgeCtx, desc, param_block(edge_param), index, status, what);
    if (edge_fetches.size() != 0) begin
      sb_entropy_taken(job, edge_fetches[$].entropy_mark, u_entropy.cfg.taken.size());
      job.key_first = edge_fetches[$].key_mark;
    end
    sb_check(job, cpl);
    reg_expect(ctx_reg(EdgeCtx, CtxCplTail), fw_cpl_head[EdgeCtx], 32'hFFFF,
               {what, ": CPL_TAIL advanced once"});
  endtask

  task automatic edge_job(input string what, output dpk_tb_cpl_t cpl);
    dpk_tb_block_t desc;
    int unsigned index;
    edge_post(desc, index);
    doorbell(EdgeCtx);
    edge_record(desc, index, StOk, what, cpl);
    reg_expect(ctx_reg(EdgeCtx, CtxDescHead), fw_desc_tail[EdgeCtx], 32'hFFFF,
               {what, ": DESC_HEAD"});
  endtask

  // raise alarm_i at the negedge after rising edge `at`, hold it and let it fall
  task automatic edge_raise_at(input longint unsigned at, output longint unsigned rise);
    @(negedge clk);
    while (cycle < at + 1) @(negedge clk);
    alarm = 1'b1;
    rise = cycle - 1;
    repeat (EdgeHigh) @(negedge clk);
    alarm = 1'b0;
  endtask

  // Rise `delay` cycles after the doorbell's B handshake, or after the descriptor's last beat when
  // from_beat is set.
  task automatic edge_raise(input int unsigned writes, input int unsigned fetches,
                            input int unsigned delay, input bit from_beat,
                            output longint unsigned rise);
    longint unsigned budget;
    if (!from_beat) begin
      wait (edge_writes != writes);
      edge_raise_at(edge_write_cycle + delay, rise);
      return;
    end
    budget = cycle + 5000;
    while (edge_fetches.size() <= fetches || edge_fetches[fetches].last == 0) begin
      @(posedge clk);
      if (cycle > budget) begin
        fail("descriptor fetch not complete within 5000 cycles of the doorbell");
        rise = 0;
        return;
      end
    end
    edge_raise_at(edge_fetches[fetches].last + delay, rise);
  endtask

  // One descriptor met by an alarm. The arrival of its last beat against the rise gives the
  // outcome: the alarm is seen two or three cycles after the rise, so an arrival one cycle or less
  // after it must leave an ALARM record, one four cycles or more after it (or none) must leave the
  // descriptor in its ring, and only the two cycles between may go either way.
  task automatic edge_point(input int unsigned delay, input bit from_beat, input bit follow,
                            output int unsigned outcome, output longint unsigned rise,
                            output longint unsigned request, output longint unsigned last);
    dpk_tb_block_t desc;
    dpk_tb_cpl_t cpl;
    int unsigned index;
    int unsigned writes;
    int unsigned fetches;
    int unsigned expected;
    int unsigned mark;
    logic [31:0] head;
    logic [31:0] tail;
    string what;

    edge_post(desc, index);
    writes = edge_writes;
    fetches = edge_fetches.size();
    mark = bus_mark();
    fork
      doorbell(EdgeCtx);
      edge_raise(writes, fetches, delay, from_beat, rise);
    join

    // drain, zeroization and any record are over once BUSY and ZEROIZING are clear
    reg_poll(RegStatus, 32'hC, 32'h0, EdgeBudget, "drain and zeroization after the alarm");
    wait_cycles(20);
    request = edge_fetches.size() > fetches ? edge_fetches[fetches].request : 0;
    last = edge_fetches.size() > fetches ? edge_fetches[fetches].last : 0;
    if (last != 0 && last + EdgeArrival <= rise + 1) expected = EdgeConsumed;
    else if (last != 0 && last + EdgeArrival <= rise + 3) expected = EdgeEither;
    else expected = EdgeStays;
    what = $sformatf("alarm %0d cycles after the %s (rise %0d, request %0d, last beat %0d)",
                     delay, from_beat ? "last beat" : "doorbell", rise, request, last);

    reg_expect(RegStatus, 32'h1, 32'hF, {what, ": STATUS"});
    reg_expect(RegIrqStatus, 32'h1_0000, 32'h1_0000, {what, ": IRQ_STATUS"});
    if (irq !== 1'b1) fail({what, ": irq_o low with the alarm latched"});
    reg_read(ctx_reg(EdgeCtx, CtxDescHead), head);
    reg_read(ctx_reg(EdgeCtx, CtxCplTail), tail);
    outcome = head[15:0] != 16'(index) ? EdgeConsumed : EdgeStays;
    if (expected != EdgeEither && outcome != expected)
      fail($sformatf("%s: descriptor %s, expected %s (DESC_HEAD %0d, CPL_TAIL %0d)", what,
                     edge_outcome_name(outcome), edge_outcome_name(expected), head[15:0],
                     tail[15:0]));
    $display("alarm edges: %s, descriptor %s", what, edge_outcome_name(outcome));

    if (outcome == EdgeConsumed) begin
      if (head[15:0] != 16'(fw_desc_tail[EdgeCtx]))
        fail($sformatf("%s: DESC_HEAD %0d, expected %0d", what, head[15:0],
                       fw_desc_tail[EdgeCtx]));
      edge_record(desc, index, StAlarm, what, cpl);
      reg_write(RegAlarmClear, 32'h1);
      reg_expect(RegStatus, 32'h0, 32'hF, {what, ": STATUS after the clear"});
      fetches = edge_fetches.size();
      expect_quiet(EdgeCtx, EdgeQuiet, {what, ": after the clear"});
      if (edge_fetches.size() != fetches)
        fail({what, ": a fetch after the clear with no descriptor"});
    end else begin
      // nothing may be written for it, and nothing admitted before the clear
      if (tail[15:0] != 16'(fw_cpl_head[EdgeCtx])) begin
        dpk_tb_cpl_t stray;
        longint unsigned addr;
        addr = fw_cpl_base[EdgeCtx] + 16 * fw_cpl_head[EdgeCtx];
        stray = cpl_decode(u_mem.store.read64(addr), u_mem.store.read64(addr + 8));
        fail($sformatf("%s: record {tag 0x%08h, %s, opcode %0d, index %0d} for a descriptor %s",
                       what, stray.tag, status_name(stray.status), stray.opcode, stray.desc_index,
                       "left in its ring"));
        fw_cpl_head[EdgeCtx] = tail[15:0];
        reg_write(ctx_reg(EdgeCtx, CtxCplHead), fw_cpl_head[EdgeCtx]);
      end
      if (bursts_touching(mark, fw_cpl_base[EdgeCtx],
                          fw_cpl_base[EdgeCtx] + 16 * fw_cpl_size[EdgeCtx]) != 0)
        fail({what, ": completion ring written"});
      reg_expect(ctx_reg(EdgeCtx, CtxStatus), 32'h2, 32'h3, {what, ": context pending"});
      fetches = edge_fetches.size();
      expect_quiet(EdgeCtx, EdgeQuiet, {what, ": before the clear"});
      if (edge_fetches.size() != fetches) fail({what, ": descriptor fetched before the clear"});
      reg_write(RegAlarmClear, 32'h1);
      reg_expect(RegStatus, 32'h0, 32'h1, {what, ": STATUS after the clear"});
      edge_record(desc, index, StOk, {what, ", run after the clear"}, cpl);
    end
    reg_expect(ctx_reg(EdgeCtx, CtxDescHead), fw_desc_tail[EdgeCtx], 32'hFFFF,
               {what, ": DESC_HEAD at the end"});
    wait_cycles(4);
    if (irq !== 1'b0) fail({what, ": irq_o high after the clear"});
    if (follow) edge_job({what, ", next job"}, cpl);
  endtask

  // rises from the doorbell's B handshake to some cycles past the last beat
  task automatic edge_sweep(input string what);
    int unsigned counts[3];
    int unsigned ahead;
    int unsigned in_flight;
    int unsigned after;
    int unsigned outcome;
    longint unsigned rise;
    longint unsigned request;
    longint unsigned last;
    foreach (counts[i]) counts[i] = 0;
    ahead = 0;
    in_flight = 0;
    after = 0;
    for (int unsigned delay = 0; delay <= EdgeMaxRise; delay++) begin
      edge_point(delay, 1'b0, 1'b0, outcome, rise, request, last);
      counts[outcome]++;
      if (request == 0 || request > rise + 3) ahead++;
      else if (request <= rise + 1 && (last == 0 || last + EdgeArrival >= rise + 4)) in_flight++;
      if (last != 0 && last + EdgeArrival <= rise + 1) after++;
      if (last != 0 && rise >= last + EdgePast) break;
      if (delay == EdgeMaxRise)
        fail($sformatf("%s: no rise came %0d cycles past the last beat", what, EdgePast));
    end
    $display("alarm edges: %s, %0d descriptors left in the ring and %0d taken, %s", what,
             counts[EdgeStays], counts[EdgeConsumed],
             $sformatf("%0d rises before the request, %0d with beats in flight, %0d after %s",
                       ahead, in_flight, after, "the last beat"));
    if (ahead == 0) fail({what, ": no alarm seen before the fetch request"});
    if (in_flight == 0) fail({what, ": no alarm seen with the fetch in flight"});
    if (after == 0) fail({what, ": no alarm seen after the last beat"});
  endtask

  // An alarm is raised in every cycle from the doorbell's B handshake to past the descriptor's
  // last beat, with zero-wait memory and again with slow, gapped reads.
  task automatic test_alarm_fetch();
    dpk_tb_cpl_t cpl;
    cycle_budget = 8000000;
    edge_setup("top_param_small.hex");
    u_mem.cfg.zero_wait();
    edge_job("first job", cpl);
    edge_sweep("zero-wait reads");
    u_mem.cfg.latency = 12;
    u_mem.cfg.r_valid_pct = 40;
    edge_sweep("slow reads");
    u_mem.cfg.zero_wait();
    edge_job("last job", cpl);
  endtask

  // One alarm_i pulse that rises offset time units after a rising edge and lasts width units, or
  // a long alarm where width is zero. Returns the cycles from the rise to the first rising edge
  // that sees irq_o high, and STATUS as read right then.
  task automatic edge_pulse(input int unsigned offset, input int unsigned width,
                            output int unsigned latency, output logic [31:0] status);
    longint unsigned rise;
    @(posedge clk);
    rise = cycle;
    #(offset);
    alarm = 1'b1;
    if (width != 0) begin
      #(width);
      alarm = 1'b0;
    end
    latency = 0;
    forever begin
      @(posedge clk);
      if (irq === 1'b1) break;
      if (cycle > rise + EdgeLatchLimit) break;
    end
    latency = cycle - rise;
    reg_read(RegStatus, status);
    if (width == 0) begin
      wait_cycles(EdgeHigh);
      alarm = 1'b0;
    end
  endtask

  // the clock period is 10 units, so 1 to 3 units is 260 to 780 ps in silicon
  localparam int unsigned EdgeShapes = 6;
  localparam int unsigned EdgeShapeOffset[EdgeShapes] = '{1, 1, 2, 2, 3, 3};
  localparam int unsigned EdgeShapeWidth[EdgeShapes] = '{1, 3, 1, 6, 1, 5};

  // A pulse that no rising edge of clk_i sees high, with no job running and in the middle of a
  // key generation, at several offsets after the edge. Each is latched within a cycle of where a
  // long alarm with the same offset is, and acts as any other alarm.
  task automatic test_alarm_pulse();
    int unsigned reference[EdgeShapes];
    logic [31:0] reference_status[EdgeShapes];
    int unsigned latency;
    logic [31:0] status;
    longint unsigned job_cycles;
    dpk_tb_cpl_t cpl;
    cycle_budget = 3000000;
    edge_setup("top_param_small.hex");
    u_mem.cfg.zero_wait();
    edge_job("first job", cpl);
    job_cycles = cpl.cycles;

    // idle
    for (int shape = 0; shape < EdgeShapes; shape++) begin
      int unsigned offset;
      int unsigned width;
      int unsigned pulses;
      dpk_tb_block_t desc;
      int unsigned index;
      int unsigned fetches;
      string what;
      offset = EdgeShapeOffset[shape];
      width = EdgeShapeWidth[shape];
      what = $sformatf("idle pulse of %0d units at %0d", width, offset);

      edge_pulse(offset, 0, reference[shape], reference_status[shape]);
      if (reference[shape] > EdgeLatchLimit || reference_status[shape][0] !== 1'b1)
        fail($sformatf("long alarm at %0d units: irq_o after %0d cycles, STATUS 0x%08h", offset,
                       reference[shape], reference_status[shape]));
      reg_poll(RegStatus, 32'hE, 32'h0, EdgeBudget, "zeroization after the long alarm");
      reg_write(RegAlarmClear, 32'h1);
      reg_expect(RegStatus, 32'h0, 32'hF, "STATUS after the long alarm's clear");
      wait_cycles(4);

      pulses = edge_pulses;
      edge_pulse(offset, width, latency, status);
      if (edge_pulses != pulses + 1) fail({what, ": a rising edge saw the pulse"});
      if (latency > EdgeLatchLimit)
        fail($sformatf("%s: irq_o low %0d cycles after the pulse", what, latency));
      else if (latency < reference[shape] || latency > reference[shape] + 1)
        fail($sformatf("%s: irq_o after %0d cycles, a long alarm after %0d", what, latency,
                       reference[shape]));
      if (status[0] !== 1'b1 || status[3] !== reference_status[shape][3])
        fail($sformatf("%s: STATUS 0x%08h as irq_o rose, 0x%08h for a long alarm", what, status,
                       reference_status[shape]));
      $display("alarm edges: %s, irq_o after %0d cycles (long alarm %0d), STATUS 0x%08h", what,
               latency, reference[shape], status);
      reg_expect(RegIrqStatus, 32'h1_0000, 32'h1_0000, {what, ": IRQ_STATUS"});
      reg_poll(RegStatus, 32'hE, 32'h0, EdgeBudget, {what, ": zeroization"});
      reg_expect(RegStatus, 32'h1, 32'hF, {what, ": STATUS"});

      // held until the clear
      edge_post(desc, index);
      fetches = edge_fetches.size();
      doorbell(EdgeCtx);
      expect_quiet(EdgeCtx, EdgeQuiet, {what, ": admission before the clear"});
      if (edge_fetches.size() != fetches) fail({what, ": descriptor fetched before the clear"});
      reg_write(RegAlarmClear, 32'h1);
      reg_expect(RegStatus, 32'h0, 32'h1, {what, ": STATUS after the clear"});
      edge_record(desc, index, StOk, {what, ", job after the clear"}, cpl);
    end

    // in a job, at a quarter, a half and three quarters of its length
    for (int shape = 0; shape < EdgeShapes; shape++) begin
      int unsigned offset;
      int unsigned width;
      int unsigned pulses;
      longint unsigned start;
      dpk_tb_block_t desc;
      dpk_tb_block_t held;
      int unsigned index;
      int unsigned held_index;
      int unsigned fetches;
      string what;
      offset = EdgeShapeOffset[shape];
      width = EdgeShapeWidth[shape];
      what = $sformatf("pulse of %0d units at %0d, %0d/4 into a job", width, offset, shape % 3 + 1);

      edge_post(desc, index);
      fetches = edge_fetches.size();
      doorbell(EdgeCtx);
      while (edge_fetches.size() <= fetches || edge_fetches[fetches].last == 0) @(posedge clk);
      start = edge_fetches[fetches].last;
      while (cycle < start + job_cycles * (shape % 3 + 1) / 4) @(posedge clk);
      pulses = edge_pulses;
      edge_pulse(offset, width, latency, status);
      if (edge_pulses != pulses + 1) fail({what, ": a rising edge saw the pulse"});
      if (latency > EdgeLatchLimit)
        fail($sformatf("%s: irq_o low %0d cycles after the pulse", what, latency));
      else if (latency < reference[shape] || latency > reference[shape] + 1)
        fail($sformatf("%s: irq_o after %0d cycles, a long alarm after %0d", what, latency,
                       reference[shape]));
      $display("alarm edges: %s, irq_o after %0d cycles, STATUS 0x%08h", what, latency, status);
      if (key_valid === 1'b1) fail({what, ": key port valid"});
      reg_poll(RegStatus, 32'hE, 32'h0, EdgeBudget, {what, ": drain and zeroization"});
      edge_record(desc, index, StAlarm, what, cpl);
      reg_expect(RegStatus, 32'h1, 32'hF, {what, ": STATUS"});
      reg_expect(RegIrqStatus, 32'h1_0000, 32'h1_0000, {what, ": IRQ_STATUS"});
      if (u_mem.outstanding() != 0) fail({what, ": memory transactions left open"});

      edge_post(held, held_index);
      fetches = edge_fetches.size();
      doorbell(EdgeCtx);
      expect_quiet(EdgeCtx, EdgeQuiet, {what, ": admission before the clear"});
      if (edge_fetches.size() != fetches) fail({what, ": descriptor fetched before the clear"});
      reg_write(RegAlarmClear, 32'h1);
      reg_expect(RegStatus, 32'h0, 32'h1, {what, ": STATUS after the clear"});
      edge_record(held, held_index, StOk, {what, ", job after the clear"}, cpl);
    end
  endtask

  // Alarms with the DMA idle right after a doorbell, and at n = 1200 alarms 5 and 31 to 50
  // cycles after the descriptor's last beat. Each is followed by a checked job.
  task automatic test_alarm_dma();
    dpk_tb_cpl_t cpl;
    int unsigned outcome;
    longint unsigned rise;
    longint unsigned request;
    longint unsigned last;
    int unsigned delays[$];
    cycle_budget = 3000000;
    edge_setup("top_param_n1200.hex");
    u_mem.cfg.zero_wait();
    edge_job("first job", cpl);
    for (int unsigned delay = 0; delay <= 2; delay++)
      edge_point(delay, 1'b0, 1'b1, outcome, rise, request, last);
    delays.push_back(5);
    for (int unsigned delay = 31; delay <= 50; delay++) delays.push_back(delay);
    foreach (delays[i]) edge_point(delays[i], 1'b1, 1'b1, outcome, rise, request, last);
  endtask
`endif
