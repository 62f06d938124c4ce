`ifndef DPK_NETLIST
  // port events by the cycle count sampled at the rising edge: register port handshakes, write
  // responses and descriptor fetches of the memory port, and irq_o while a trace is on
  longint unsigned port_aw_cycle = 0;
  longint unsigned port_w_cycle = 0;
  longint unsigned port_ar_cycle = 0;
  longint unsigned port_b_cycle = 0;
  longint unsigned axi_b_cycles[$];
  longint unsigned fetch_addrs[$];
  longint unsigned fetch_cycles[$];
  bit irq_trace_on = 1'b0;
  logic irq_trace[$];
  longint unsigned irq_trace_cycle[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axil_awvalid && s_axil_awready) port_aw_cycle = cycle;
      if (s_axil_wvalid && s_axil_wready) port_w_cycle = cycle;
      if (s_axil_arvalid && s_axil_arready) port_ar_cycle = cycle;
      if (s_axil_bvalid && s_axil_bready) port_b_cycle = cycle;
      if (m_axi_bvalid && m_axi_bready) axi_b_cycles.push_back(cycle);
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 0 && m_axi_arlen == 15) begin
        fetch_addrs.push_back(m_axi_araddr);
        fetch_cycles.push_back(cycle);
      end
    end
    if (irq_trace_on) begin
      irq_trace.push_back(irq);
      irq_trace_cycle.push_back(cycle);
    end
  end

  function automatic longint unsigned port_write_cycle();
    return port_aw_cycle > port_w_cycle ? port_aw_cycle : port_w_cycle;
  endfunction

  // waits for the record of a job whose response is to be held, which is its only write
  task automatic wait_record_beats(input int unsigned beats, input string what);
    longint unsigned start;
    start = cycle;
    while (u_mem.store.wbeats.size() < beats + 2 && cycle - start < 5000) @(posedge clk);
    if (u_mem.store.wbeats.size() < beats + 2) fail({what, ": record not written"});
  endtask

  // the reference model's record of a job that stops before any output
`ifdef DPK_MODEL
  function automatic bit model_record(input sb_job_t job, output logic [63:0] record[2]);
    longint unsigned desc_words[16];
    longint unsigned param_words[16];
    longint unsigned image_addr[];
    longint unsigned image_data[];
    longint unsigned entropy[];
    longint unsigned write_addr[];
    longint unsigned write_data[];
    int unsigned write_strb[];
    longint unsigned cpl_words[2];
    longint unsigned key_words[8];
    int unsigned write_count;
    int unsigned key_count;
    int result;
    foreach (desc_words[i]) desc_words[i] = job.desc[i];
    foreach (param_words[i]) param_words[i] = job.param[i];
    image_addr = new[job.image_addr.size()];
    image_data = new[job.image_data.size()];
    foreach (image_addr[i]) begin
      image_addr[i] = job.image_addr[i];
      image_data[i] = job.image_data[i];
    end
    entropy = new[job.entropy.size()];
    foreach (entropy[i]) entropy[i] = job.entropy[i];
    write_addr = new[16];
    write_data = new[16];
    write_strb = new[16];
    dpk_model_setup(job.desc_index, 32'(job.win_base), 32'(job.win_end), job.entropy_cutoff);
    dpk_model_setup_ka(32'(job.ka_enable));
    result = dpk_model_run_job(job.ctx, desc_words, param_words, image_addr, image_data, entropy,
                               write_addr, write_data, write_strb, write_count, cpl_words,
                               key_words, key_count);
    record[0] = cpl_words[0];
    record[1] = cpl_words[1];
    return result == 0 && write_count == 0 && key_count == 0;
  endfunction
`endif

  task automatic model_stop_check(input sb_job_t job, input dpk_tb_cpl_t cpl);
`ifdef DPK_MODEL
    logic [63:0] record[2];
    if (!model_record(job, record))
      fail($sformatf("%s: the reference model ran the job past its stop", job.what));
    else if (record[0] != cpl.w0 || record[1][63:32] != cpl.w1[63:32])
      fail($sformatf("%s: record 0x%016h 0x%016h, model 0x%016h 0x%016h", job.what, cpl.w0,
                     cpl.w1, record[0], record[1]));
`else
    fail($sformatf("%s: built without the reference model", job.what));
`endif
  endtask

  // A write and a read of one register driven straight onto the register port, so that both
  // can be presented in one cycle, the read lag cycles after the write. The driver's own server
  // must be idle meanwhile, because it drives the same wires.
  typedef struct {
    logic [31:0] rdata;
    logic [1:0] rresp;
    logic [1:0] bresp;
    longint unsigned write_cycle;
    longint unsigned read_cycle;
  } collide_result_t;

  task automatic collide_access(input logic [11:0] addr, input logic [31:0] wdata,
                                input logic [3:0] wstrb, input int lag,
                                output collide_result_t result);
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit b_done;
    bit r_done;
    int unsigned step;
    aw_done = 1'b0;
    w_done = 1'b0;
    ar_done = 1'b0;
    b_done = 1'b0;
    r_done = 1'b0;
    result.rdata = 'x;
    result.rresp = 2'bxx;
    result.bresp = 2'bxx;
    step = 0;
    @(negedge clk);
    u_axil.awaddr_o = addr;
    u_axil.awprot_o = 3'b000;
    u_axil.wdata_o = wdata;
    u_axil.wstrb_o = wstrb;
    u_axil.araddr_o = addr;
    u_axil.arprot_o = 3'b000;
    u_axil.bready_o = 1'b1;
    u_axil.rready_o = 1'b1;
    while (!(b_done && r_done)) begin
      if (!aw_done) u_axil.awvalid_o = lag >= 0 || step >= -lag;
      if (!w_done) u_axil.wvalid_o = lag >= 0 || step >= -lag;
      if (!ar_done) u_axil.arvalid_o = lag <= 0 || step >= lag;
      @(posedge clk);
      if (u_axil.awvalid_o && s_axil_awready) aw_done = 1'b1;
      if (u_axil.wvalid_o && s_axil_wready) w_done = 1'b1;
      if (u_axil.arvalid_o && s_axil_arready) ar_done = 1'b1;
      if (s_axil_bvalid && !b_done) begin
        b_done = 1'b1;
        result.bresp = s_axil_bresp;
      end
      if (s_axil_rvalid && !r_done) begin
        r_done = 1'b1;
        result.rdata = s_axil_rdata;
        result.rresp = s_axil_rresp;
      end
      @(negedge clk);
      if (aw_done) u_axil.awvalid_o = 1'b0;
      if (w_done) u_axil.wvalid_o = 1'b0;
      if (ar_done) u_axil.arvalid_o = 1'b0;
      if (b_done) u_axil.bready_o = 1'b0;
      if (r_done) u_axil.rready_o = 1'b0;
      step++;
      if (step > 200) begin
        fail($sformatf("colliding accesses to 0x%03h did not finish", addr));
        u_axil.idle();
        return;
      end
    end
    result.write_cycle = port_write_cycle();
    result.read_cycle = port_ar_cycle;
  endtask

  int unsigned collide_same = 0;

  // bytes selected by a write strobe
  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // one write and one read of a register, the read presented lag cycles after the write. A read
  // accepted before or with the write returns the old value; one accepted later may return
  // either, and a read after the write response returns the new value.
  task automatic collide_check(input logic [11:0] addr, input logic [31:0] wdata,
                               input logic [3:0] wstrb, input int lag,
                               input logic [31:0] previous, input logic [31:0] written,
                               input logic [31:0] mask, input string what);
    collide_result_t r;
    string when;
    collide_access(addr, wdata, wstrb, lag, r);
    when = r.read_cycle < r.write_cycle ? "before" : r.read_cycle == r.write_cycle ? "with"
        : "after";
    if (r.bresp !== RespOkay || r.rresp !== RespOkay)
      fail($sformatf("%s: responses %b and %b", what, r.bresp, r.rresp));
    if (r.read_cycle <= r.write_cycle) begin
      if ((r.rdata & mask) !== (previous & mask))
        fail($sformatf("%s: read accepted %s the write returned 0x%08h, old value 0x%08h", what,
                       when, r.rdata, previous));
    end else if ((r.rdata & mask) !== (previous & mask)
                 && (r.rdata & mask) !== (written & mask)) begin
      fail($sformatf("%s: later read returned 0x%08h, neither 0x%08h nor 0x%08h", what, r.rdata,
                     previous, written));
    end
    if (r.read_cycle == r.write_cycle) collide_same++;
    reg_expect(addr, written, mask, {what, " after the write"});
  endtask

  // a register read and written in one cycle, lag from two cycles early to two late
  task automatic collide_rw(input logic [11:0] addr, input logic [31:0] field,
                            inout logic [31:0] value, input string name);
    for (int lag = -2; lag <= 2; lag++) begin
      logic [31:0] data;
      logic [3:0] strb;
      logic [31:0] next;
      data = $urandom;
      strb = lag == 0 ? 4'hF : 4'($urandom_range(15, 1));
      next = ((value & ~strobe_mask(strb)) | (data & strobe_mask(strb))) & field;
      collide_check(addr, data, strb, lag, value, next, '1,
                    $sformatf("%s strobe %b lag %0d", name, strb, lag));
      value = next;
    end
  endtask

  // a read-only register keeps its value under the write
  task automatic collide_ro(input logic [11:0] addr, input logic [31:0] mask, input string name);
    logic [31:0] value;
    reg_read(addr, value);
    for (int lag = -1; lag <= 1; lag++)
      collide_check(addr, ~value, 4'hF, lag, value, value, mask,
                    $sformatf("%s lag %0d", name, lag));
  endtask

  // W1C writes of IRQ against a read, and against the completion that sets DONE
  localparam int unsigned CollideW1cCtx = 6;
  localparam int unsigned CollideFaultCtx = 10;
  localparam int unsigned CollideRwCtx = 9;

  // outcome of one W1C against one completion, by the W1C's acceptance relative to the record's
  // write response
  localparam int unsigned IrqBefore = 0;
  localparam int unsigned IrqMet = 1;
  localparam int unsigned IrqAfter = 2;

  typedef struct {
    int offset;
    longint relative;
    bit preset;
    bit seen;
    bit dip;
    bit done;
    int unsigned outcome;
  } irq_point_t;

  logic [1:0] collide_irq_case = 2'd0;

  task automatic collide_irq_mark(input int unsigned outcome);
    @(negedge clk);
    collide_irq_case = 2'(outcome + 1);
    @(negedge clk);
    collide_irq_case = 2'd0;
  endtask

  // A quick job on the context with its record response held, then the response released and a
  // W1C of DONE started offset cycles later (earlier where negative). With preset the DONE of an
  // earlier job is still set.
  task automatic irq_point(input int unsigned ctx, input bit preset, input int offset,
                           input int unsigned tag, output irq_point_t p);
    int unsigned slot;
    int unsigned beats;
    int unsigned responses;
    logic [1:0] resp;
    logic [31:0] data;
    dpk_tb_cpl_t cpl;
    longint unsigned w1c_cycle;
    longint unsigned w1c_done;
    longint unsigned b_cycle;
    longint unsigned first_high;
    int unsigned falls;
    int unsigned rises;
    p.offset = offset;
    p.preset = preset;

    // DONE left set by a job, or cleared
    if (preset) begin
      post(ctx, quick_desc(ctx, tag), slot);
      wait_cpl(ctx, cpl);
      expect_cpl(cpl, ctx, tag, StDesc, 0, slot, $sformatf("IRQ sweep %0d first job", offset));
    end else begin
      reg_write(ctx_reg(ctx, CtxIrq), 32'h3);
    end
    wait_cycles(3);
    reg_expect(ctx_reg(ctx, CtxIrq), 32'(preset), 32'h3, "IRQ before the sweep point");
    if (irq !== preset) fail($sformatf("irq_o %b before the sweep point, DONE %b", irq, preset));

    // record written, its response held
    u_mem.cfg.b_valid_pct = 0;
    beats = u_mem.store.wbeats.size();
    post(ctx, quick_desc(ctx, tag + 1), slot);
    wait_record_beats(beats, $sformatf("IRQ sweep %0d", offset));
    wait_cycles(4);

    irq_trace.delete();
    irq_trace_cycle.delete();
    irq_trace_on = 1'b1;
    responses = axi_b_cycles.size();
    fork
      begin
        repeat (offset > 0 ? offset + 1 : 1) @(negedge clk);
        u_axil.write32(ctx_reg(ctx, CtxIrq), 32'h1, resp, 4'hF, 1'b1);
      end
      begin
        repeat (offset < 0 ? 1 - offset : 1) @(negedge clk);
        u_mem.cfg.b_valid_pct = 100;
      end
    join
    w1c_cycle = port_write_cycle();
    w1c_done = port_b_cycle;
    while (axi_b_cycles.size() == responses) @(posedge clk);
    b_cycle = axi_b_cycles[responses];
    wait_cycles(12);
    irq_trace_on = 1'b0;
    reg_read(ctx_reg(ctx, CtxIrq), data);
    p.done = data[0];
    p.relative = longint'(w1c_cycle) - longint'(b_cycle);
    if (resp !== RespOkay) fail($sformatf("W1C of IRQ answered %b", resp));
    wait_cpl(ctx, cpl);
    expect_cpl(cpl, ctx, tag + 1, StDesc, 0, slot, $sformatf("IRQ sweep %0d job", offset));

    // the trace of irq_o, which follows DONE one cycle later
    first_high = 0;
    falls = 0;
    rises = 0;
    p.dip = 1'b0;
    foreach (irq_trace[i]) begin
      if (irq_trace_cycle[i] > b_cycle && irq_trace[i] && first_high == 0)
        first_high = irq_trace_cycle[i];
      if (i > 0 && irq_trace[i-1] && !irq_trace[i]) falls++;
      if (i > 0 && !irq_trace[i-1] && irq_trace[i]) begin
        rises++;
        if (preset) p.dip = 1'b1;
      end
    end
    p.seen = first_high != 0;
    if (irq !== p.done) fail($sformatf("sweep %0d: irq_o %b with DONE %b", offset, irq, p.done));
    if (falls > 1 || rises > 1)
      fail($sformatf("sweep %0d: irq_o fell %0d and rose %0d times", offset, falls, rises));

    // the completion sets DONE, so it shows on irq_o unless it was set already
    if (!preset && !p.seen)
      fail($sformatf("sweep %0d: DONE never reached irq_o, W1C %0d cycles from the response",
                     offset, p.relative));

    // a W1C whose response came back before the completion cannot clear it, and one accepted
    // once DONE showed on irq_o must
    if (w1c_done <= b_cycle && !p.done)
      fail($sformatf("sweep %0d: DONE cleared by a W1C that finished before the completion",
                     offset));
    if (!preset && p.seen && w1c_cycle > first_high && p.done)
      fail($sformatf("sweep %0d: DONE still set after a W1C accepted once it showed", offset));

    if (!p.done) p.outcome = IrqAfter;
    else if (p.dip || !preset) p.outcome = IrqBefore;
    else p.outcome = IrqMet;
    if (preset) collide_irq_mark(p.outcome);
  endtask

  // outcomes ordered by the W1C's acceptance: cleared before the completion, met, cleared after
  task automatic irq_sweep(input int unsigned ctx, input bit preset, inout int unsigned tag);
    irq_point_t points[$];
    int unsigned counts[3];
    counts = '{0, 0, 0};
    for (int offset = -8; offset <= 8; offset++) begin
      irq_point_t p;
      irq_point(ctx, preset, offset, tag, p);
      tag += 2;
      points.push_back(p);
      counts[p.outcome]++;
      $display("IRQ sweep, DONE %s: offset %0d, W1C %0d cycles from the record response, DONE %b%s",
               preset ? "set" : "clear", offset, p.relative, p.done, p.dip ? " after a dip" : "");
    end
    for (int i = 1; i < points.size(); i++)
      for (int j = i; j > 0 && points[j].relative < points[j-1].relative; j--) begin
        irq_point_t swap;
        swap = points[j];
        points[j] = points[j-1];
        points[j-1] = swap;
      end
    for (int i = 1; i < points.size(); i++) begin
      if (points[i].relative != points[i-1].relative && points[i].outcome < points[i-1].outcome)
        fail($sformatf("W1C %0d cycles from the completion gives outcome %0d, %0d cycles gives %0d",
                       points[i-1].relative, points[i-1].outcome, points[i].relative,
                       points[i].outcome));
      // with DONE already set, the W1C that meets the completion leaves it set without a dip
      if (preset && points[i-1].outcome == IrqBefore && points[i].outcome == IrqAfter
          && points[i].relative == points[i-1].relative + 1)
        fail($sformatf("no W1C met the completion, %0d cycles clears before it and %0d after",
                       points[i-1].relative, points[i].relative));
    end
    if (counts[IrqBefore] == 0 || counts[IrqAfter] == 0)
      fail($sformatf("IRQ sweep with DONE %0d did not reach both sides of the completion",
                     preset));
  endtask

  task automatic test_regs_collide();
    logic [31:0] value;
    int unsigned tag;
    int unsigned slot;
    dpk_tb_cpl_t cpl;
    cycle_budget = 200000;
    reg_poll(RegStatus, 32'h8, 32'h0, 20000, "zeroization after reset");

    // read-write registers, global and of an idle context
    value = 32'h10;
    collide_rw(RegEntropyCutoff, 32'h0000_00FF, value, "ENTROPY_CUTOFF");
    value = ResetReseedLimit;
    collide_rw(RegReseedLimit, 32'h0000_FFFF, value, "RESEED_LIMIT");
    value = 32'h0;
    for (int lag = -1; lag <= 1; lag++) begin
      logic [31:0] data;
      data = $urandom & 32'h7FFF_FFFF;
      collide_check(KaCtrlAddr, data, 4'hF, lag, value, data & KaCtrlMask, '1,
                    $sformatf("KA_CTRL lag %0d", lag));
      value = data & KaCtrlMask;
    end
    value = 32'h0;
    collide_rw(ctx_reg(CollideRwCtx, CtxDescBase), 32'hFFFF_FF80, value, "DESC_BASE");
    value = 32'h0;
    collide_rw(ctx_reg(CollideRwCtx, CtxDescTail), 32'h0000_FFFF, value, "DESC_TAIL");
    value = 32'h0;
    collide_rw(ctx_reg(CollideRwCtx, CtxCplHead), 32'h0000_FFFF, value, "CPL_HEAD");
    value = 32'h0;
    collide_rw(ctx_reg(CollideRwCtx, CtxWinEnd), 32'hFFFF_FFF8, value, "WIN_END");
    reg_write(RegEntropyCutoff, 32'd16);
    reg_write(RegReseedLimit, ResetReseedLimit);
    reg_write(KaCtrlAddr, 32'h0);

    // read-only registers
    collide_ro(RegId, '1, "ID");
    collide_ro(RegVersion, '1, "VERSION");
    collide_ro(RegStatus, '1, "STATUS");
    collide_ro(RegIrqStatus, '1, "IRQ_STATUS");
    collide_ro(ctx_reg(CollideRwCtx, CtxDescHead), '1, "DESC_HEAD");
    collide_ro(ctx_reg(CollideRwCtx, CtxCplTail), '1, "CPL_TAIL");
    collide_ro(ctx_reg(CollideRwCtx, CtxStatus), '1, "context STATUS");

    // W1C of DONE after a job, and of FAULT after a ring fault on the same context
    tag = 32'hC011_0000;
    ctx_open(CollideFaultCtx, 8, 8);
    post(CollideFaultCtx, quick_desc(CollideFaultCtx, tag), slot);
    wait_cpl(CollideFaultCtx, cpl);
    expect_cpl(cpl, CollideFaultCtx, tag, StDesc, 0, slot, "job before the W1C collisions");
    reg_write(ctx_reg(CollideFaultCtx, CtxWinBase), 32'(region(CollideFaultCtx) + 128 * 8));
    post(CollideFaultCtx, quick_desc(CollideFaultCtx, tag + 1), slot);
    reg_poll(ctx_reg(CollideFaultCtx, CtxStatus), 32'h8, 32'h8, 4000, "ring fault");
    collide_check(ctx_reg(CollideFaultCtx, CtxIrq), 32'h0, 4'hF, 0, 32'h3, 32'h3, '1,
                  "IRQ W1C of nothing");
    collide_check(ctx_reg(CollideFaultCtx, CtxIrq), 32'h1, 4'hF, 0, 32'h3, 32'h2, '1,
                  "IRQ W1C of DONE");
    collide_check(ctx_reg(CollideFaultCtx, CtxIrq), 32'hFFFF_FFFE, 4'hF, 0, 32'h2, 32'h0, '1,
                  "IRQ W1C of FAULT");
    for (int lag = -1; lag <= 1; lag++) begin
      ctx_open(CollideW1cCtx, 8, 8);
      tag += 16;
      post(CollideW1cCtx, quick_desc(CollideW1cCtx, tag), slot);
      wait_cpl(CollideW1cCtx, cpl);
      expect_cpl(cpl, CollideW1cCtx, tag, StDesc, 0, slot, "job before a W1C collision");
      collide_check(ctx_reg(CollideW1cCtx, CtxIrq), 32'h1, 4'b0001, lag, 32'h1, 32'h0, '1,
                    $sformatf("IRQ W1C of DONE lag %0d", lag));
    end
    if (collide_same == 0) fail("no read and write of one register accepted in one cycle");

    // a W1C of DONE in the cycle of a new completion
    u_mem.cfg.zero_wait();
    ctx_open(CollideW1cCtx, 8, 8, 1'b1, 1'b1);
    tag = 32'hC012_0000;
    irq_sweep(CollideW1cCtx, 1'b0, tag);
    irq_sweep(CollideW1cCtx, 1'b1, tag);
    $display("regs_collide: %0d reads and writes of one register accepted in one cycle",
             collide_same);
  endtask

  // admission checks in the order the block runs them
  localparam int unsigned CheckDesc = 0;
  localparam int unsigned CheckParamWindow = 1;
  localparam int unsigned CheckParamBus = 2;
  localparam int unsigned CheckParam = 3;
  localparam int unsigned CheckBufferWindow = 4;
  localparam int unsigned OrderChecks = 5;
  localparam int unsigned OrderCtx = 9;
  localparam int unsigned OrderRounds = 3;

  logic order_done = 1'b0;
  logic [OrderChecks-1:0] order_mask = '0;
  bit order_watch = 1'b0;
  int unsigned order_busy_cycles = 0;

  always @(posedge clk) begin
    if (order_watch && (dut.seq_all_unit_en !== '0 || dut.ram_any_cs !== 1'b0))
      order_busy_cycles++;
  end

  function automatic int unsigned order_status(input int unsigned check);
    case (check)
      CheckDesc: return StDesc;
      CheckParamBus: return StBus;
      CheckParam: return StParam;
      default: return StWindow;
    endcase
  endfunction

  function automatic string order_check_name(input int unsigned check);
    case (check)
      CheckDesc: return "DESC";
      CheckParamWindow: return "WINDOW on the parameter block";
      CheckParamBus: return "BUS on the parameter fetch";
      CheckParam: return "PARAM";
      default: return "WINDOW on a buffer";
    endcase
  endfunction

  // words of the buffers an opcode uses, w(i) with its length in bytes
  function automatic void order_buffers(input int unsigned opcode, input dpk_tb_param_t p,
                                        output int unsigned words[$],
                                        output int unsigned lengths[$]);
    int unsigned ek;
    int unsigned ct;
    ek = span_of(ek_bytes(p.n));
    ct = span_of(ct_bytes(p.n, p.l));
    case (opcode)
      OpKeygen: begin
        words = '{2, 3, 4};
        lengths = '{ek, DkBytes, DkBytes};
      end
      OpEncaps: begin
        words = '{2, 5, 6, 7};
        lengths = '{ek, ct, KeyBytes, KeyBytes};
      end
      default: begin
        words = '{2, 3, 4, 5, 6, 7};
        lengths = '{ek, DkBytes, DkBytes, ct, KeyBytes, KeyBytes};
      end
    endcase
  endfunction

  // a descriptor, its parameter block and a bus error that fail exactly the checks in mask
  task automatic order_build(input logic [OrderChecks-1:0] mask, input int unsigned slot,
                             input int unsigned tag, output dpk_tb_block_t desc,
                             output dpk_tb_block_t param, output string what);
    dpk_tb_desc_t d;
    dpk_tb_param_t p;
    int unsigned opcode;
    int unsigned words[$];
    int unsigned lengths[$];
    int unsigned pick;
    bit small_set;
    longint unsigned base;
    longint unsigned win_end;
    base = region(OrderCtx);
    win_end = base + RegionBytes;
    opcode = $urandom_range(OpDecaps, OpKeygen);
    small_set = $urandom_range(1);
    p = small_set ? param_small : param_hqc1;
    d = job_desc(OrderCtx, opcode, tag, slot);
    what = $sformatf("opcode %0d, %s set", opcode, small_set ? "small" : "HQC-1");
    u_mem.cfg.err_hi = 0;

    // a used buffer below the window, or across its end by its own length
    if (mask[CheckBufferWindow]) begin
      order_buffers(opcode, p, words, lengths);
      pick = $urandom_range(words.size() - 1);
      if (mask[CheckParam] || $urandom_range(1)) begin
        d.addr[words[pick]-1] = base - 8 * $urandom_range(16, 1);
        what = {what, $sformatf(", w%0d below the window", words[pick])};
      end else begin
        d.addr[words[pick]-1] = win_end - lengths[pick] + 8;
        what = {what, $sformatf(", w%0d across the window end", words[pick])};
      end
    end

    // parameter block outside the window, a copy of it placed there all the same
    if (mask[CheckParamWindow]) begin
      case ($urandom_range(2))
        0: d.addr[0] = base - 128;
        1: d.addr[0] = base - 8;
        default: d.addr[0] = win_end - 64;
      endcase
      what = {what, $sformatf(", parameter block at window offset %0d",
                              longint'(d.addr[0]) - longint'(base))};
    end

    param = param_block(p);
    if (mask[CheckParam]) begin
      pick = $urandom_range(small_set ? 5 : 4);
      case (pick)
        0: begin
          param[1][23:0] = param[1][23:0] + 1;
          param[1][55:32] = param[1][23:0] * p.n;
          what = {what, ", n_mu one too large"};
        end
        1: begin
          param[0][23:16] = 8'd0;
          what = {what, ", omega 0"};
        end
        2: begin
          param[0][48] = 1'b1;
          what = {what, ", reserved bit 48 of w0"};
        end
        3: begin
          param[2][32] = 1'b0;
          what = {what, ", field polynomial bit 0 clear"};
        end
        4: begin
          param[13][47:32] = param[13][47:32] - 1;
          what = {what, ", s past the end of ek"};
        end
        default: begin
          // m = 15 on the small set
          d.flags |= 1 << FlagHiding;
          what = {what, ", hiding with m below 16"};
        end
      endcase
    end
    u_mem.store.write_block(d.addr[0], param);

    // the error falls on a word outside the window where the block lies partly inside, so that
    // the descriptor ring next to it still reads cleanly
    if (mask[CheckParamBus]) begin
      do u_mem.cfg.err_lo = d.addr[0] + 8 * $urandom_range(15);
      while (mask[CheckParamWindow] && u_mem.cfg.err_lo >= base && u_mem.cfg.err_lo < win_end);
      u_mem.cfg.err_hi = u_mem.cfg.err_lo + 8;
      u_mem.cfg.err_resp = $urandom_range(1) ? RespSlvErr : RespDecErr;
      what = {what, $sformatf(", %s on parameter word %0d",
                              u_mem.cfg.err_resp == RespSlvErr ? "SLVERR" : "DECERR",
                              (u_mem.cfg.err_lo - d.addr[0]) / 8)};
    end

    desc = desc_block(d);
    if (mask[CheckDesc]) begin
      pick = $urandom_range(8);
      case (pick)
        0: begin
          desc[0][7:0] = $urandom_range(1) ? 8'd0 : 8'($urandom_range(255, 4));
          what = {what, $sformatf(", opcode byte %0d", desc[0][7:0])};
        end
        1: begin
          desc[0][9:8] = 2'd3;
          what = {what, ", lanes 3"};
        end
        2: begin
          desc[0][$urandom_range(31, 16)] = 1'b1;
          what = {what, ", zero field of w0 set"};
        end
        3: begin
          desc[0][8+$urandom_range(7, 6)] = 1'b1;
          what = {what, ", flag bit 6 or 7"};
        end
        4: begin
          if (opcode == OpKeygen) desc[0][8+FlagKeyPort] = 1'b1;
          else desc[0][8+FlagKeyMem] = 1'b0;
          what = {what, ", key flags wrong for the opcode"};
        end
        5: begin
          pick = $urandom_range(8, 2);
          desc[pick] = desc[pick] + 4;
          what = {what, $sformatf(", w%0d misaligned", pick)};
        end
        6: begin
          pick = $urandom_range(15, 9);
          desc[pick][$urandom_range(63)] = 1'b1;
          what = {what, $sformatf(", reserved word w%0d set", pick)};
        end
        7: begin
          pick = $urandom_range(8, 1);
          desc[pick][$urandom_range(63, 32)] = 1'b1;
          what = {what, $sformatf(", upper half of w%0d set", pick)};
        end
        default: begin
          // KA_CTRL stays clear in this test
          desc[0][8+DescSuppliedBit] = 1'b1;
          what = {what, ", SUPPLIED without the mode"};
        end
      endcase
    end
  endtask

  // one descriptor failing the checks in mask: the first of them is reported and nothing runs
  task automatic order_case(input logic [OrderChecks-1:0] mask, inout int unsigned tag);
    dpk_tb_block_t desc;
    dpk_tb_block_t param;
    dpk_tb_cpl_t cpl;
    string what;
    int unsigned first;
    int unsigned slot;
    int unsigned mark;
    int unsigned entropy_mark;
    int unsigned key_mark;
    int unsigned param_beats;
    logic [31:0] data;
    first = 0;
    while (!mask[first]) first++;
    slot = fw_desc_tail[OrderCtx];
    order_build(mask, slot % 32, tag, desc, param, what);
    what = $sformatf("checks %b (%s)", mask, what);
    mark = bus_mark();
    entropy_mark = u_entropy.cfg.taken.size();
    key_mark = u_key.cfg.beats.size();
    order_busy_cycles = 0;
    order_watch = 1'b1;
    post(OrderCtx, desc, slot);
    wait_cpl(OrderCtx, cpl);
    order_watch = 1'b0;
    u_mem.cfg.err_hi = 0;
    expect_cpl(cpl, OrderCtx, desc[0][63:32], order_status(first), desc[0][7:0], slot, what);
    if (cpl.status != order_status(first))
      $display("%s: expected %s first", what, order_check_name(first));

    // the model knows no bus errors
    if (first != CheckParamBus)
      model_stop_check(sb_model_job(OrderCtx, desc, param, slot, order_status(first), what), cpl);

    // the descriptor fetch, the parameter block where its checks were reached, and the record
    param_beats = 0;
    for (int unsigned i = mark; i < bus_mark(); i++) begin
      dpk_tb_bus_rec_t b;
      b = u_mem.store.bursts[i];
      if (!b.write && b.id == 0 && b.beats == 16 && b.addr == fw_desc_base[OrderCtx] + 128 * slot)
        continue;
      if (b.write && b.id == 0 && b.beats == 2 && b.addr == fw_cpl_base[OrderCtx]
          + 16 * ((fw_cpl_head[OrderCtx] + fw_cpl_size[OrderCtx] - 1) % fw_cpl_size[OrderCtx]))
        continue;
      if (!b.write && b.id == 0 && b.addr >= desc[1] && b.addr + 8 * b.beats <= desc[1] + 128) begin
        param_beats += b.beats;
        continue;
      end
      fail($sformatf("%s: %s of %0d beats at 0x%08h", what, b.write ? "write" : "read", b.beats,
                     b.addr));
    end
    if (param_beats != (first >= CheckParamBus ? 16 : 0))
      fail($sformatf("%s: %0d parameter words read", what, param_beats));
    if (u_entropy.cfg.taken.size() != entropy_mark)
      fail($sformatf("%s: %0d entropy words taken", what,
                     u_entropy.cfg.taken.size() - entropy_mark));
    if (u_key.cfg.beats.size() != key_mark) fail($sformatf("%s: key port beats", what));
    if (order_busy_cycles != 0)
      fail($sformatf("%s: unit enables or RAM selects in %0d cycles", what, order_busy_cycles));
    reg_read(ctx_reg(OrderCtx, CtxStatus), data);
    if (data[15:8] != 8'(order_status(first)) || data[3] || data[0])
      fail($sformatf("%s: context STATUS 0x%08h", what, data));
    reg_write(ctx_reg(OrderCtx, CtxIrq), 32'h1);

    @(negedge clk);
    order_mask = mask;
    order_done = 1'b1;
    @(negedge clk);
    order_done = 1'b0;
    tag++;
  endtask

  // every set of two or more failing checks, then each check alone, in several rounds
  task automatic test_check_order();
    int unsigned tag;
    int unsigned cases;
    cycle_budget = 400000;
    load_cases();
    reg_poll(RegStatus, 32'h8, 32'h0, 20000, "zeroization after reset");
    ctx_open(OrderCtx, 64, 64);
    u_mem.cfg.backpressure(70);
    tag = 32'h0D0E_0000;
    cases = 0;
    for (int unsigned round = 0; round < OrderRounds; round++) begin
      for (int unsigned mask = 1; mask < (1 << OrderChecks); mask++) begin
        if ($countones(mask) < 2) continue;
        order_case(OrderChecks'(mask), tag);
        cases++;
      end
      for (int unsigned check = 0; check < OrderChecks; check++) begin
        order_case(OrderChecks'(1 << check), tag);
        cases++;
      end
    end
    $display("check_order: %0d descriptors", cases);
  endtask
  // runs of identical entropy words, placed by the word's index within the job
  localparam int unsigned HealthCtx = 3;
  localparam int unsigned HealthReseedWords = PrngSeedWords;
  localparam int unsigned HealthKeygenDraws = 42;
  localparam int unsigned HealthEncapsDraws = 29;
  localparam int unsigned HealthPlaceReseed = 0;
  localparam int unsigned HealthPlaceDraw = 1;
  localparam int unsigned HealthPlaceLater = 2;

  longint unsigned health_run_last = 0;
  bit health_run_on = 1'b0;
  logic health_done = 1'b0;
  logic [7:0] health_cutoff = 8'd16;
  logic [1:0] health_place = 2'd0;
  logic health_pass = 1'b0;

  // The source computes each word right after the one before is taken and holds it until the
  // next transfer, so the repeat ends once the run's last word is on offer. Its valid stays high
  // throughout, because a dropped word is computed again with the repeat already ended.
  always @(negedge clk) begin
    if (health_run_on && u_entropy.cfg.index >= health_run_last) begin
      u_entropy.cfg.repeat_after = 0;
      health_run_on = 1'b0;
    end
  end

  function automatic int unsigned health_place_of(input int unsigned opcode,
                                                  input int unsigned start);
    if (start < HealthReseedWords) return HealthPlaceReseed;
    if (start < (opcode == OpKeygen ? HealthKeygenDraws : HealthEncapsDraws))
      return HealthPlaceDraw;
    return HealthPlaceLater;
  endfunction

  // one job of the small set with a run of length words from word start, none where length is 0
  task automatic health_job(input int unsigned opcode, input int unsigned cutoff,
                            input int unsigned start, input int unsigned length,
                            input int unsigned status, inout int unsigned tag);
    dpk_tb_desc_t d;
    dpk_tb_block_t desc;
    dpk_tb_cpl_t cpl;
    sb_job_t job;
    string what;
    longint unsigned base;
    int unsigned mark;
    int unsigned wmark;
    int unsigned key_mark;
    int unsigned slot;
    int unsigned taken;
    what = $sformatf("%s at cutoff %0d, run of %0d from word %0d",
                     opcode == OpKeygen ? "keygen" : "encaps", cutoff, length, start);
    reg_write(RegEntropyCutoff, cutoff);
    d = job_desc(HealthCtx, opcode, tag);
    desc = desc_block(d);
    job = sb_model_job(HealthCtx, desc, param_block(param_small), fw_desc_tail[HealthCtx], status,
                       what);
    job.entropy_cutoff = cutoff;
    if (opcode == OpEncaps) sb_image(job, d.addr[1], span_of(ek_bytes(param_small.n)) / 8);

    // the word on offer now is the job's first
    base = u_entropy.cfg.index;
    mark = u_entropy.cfg.taken.size();
    wmark = bus_mark();
    key_mark = u_key.cfg.beats.size();
    if (length != 0) begin
      u_entropy.cfg.repeat_after = base + start;
      health_run_last = base + start + length - 1;
      health_run_on = 1'b1;
    end
    post(HealthCtx, desc, slot);
    wait_cpl(HealthCtx, cpl, 400000);
    health_run_on = 1'b0;
    u_entropy.cfg.repeat_after = 0;
    taken = u_entropy.cfg.taken.size() - mark;
    sb_entropy_taken(job, mark, u_entropy.cfg.taken.size());
    $display("%s: %s after %0d entropy words, %0d cycles", what, status_name(cpl.status), taken,
             cpl.cycles);

    // the run as placed, and distinct words around it
    if (length != 0 && taken >= start + length) begin
      for (int unsigned i = start; i < start + length; i++)
        if (job.entropy[i] != job.entropy[start])
          fail($sformatf("%s: word %0d breaks the run", what, i));
      if (job.entropy[start-1] == job.entropy[start])
        fail($sformatf("%s: the run starts early", what));
      if (taken > start + length && job.entropy[start+length] == job.entropy[start])
        fail($sformatf("%s: the run goes on past its end", what));
    end else if (length != 0 && status != StOk) begin
      fail($sformatf("%s: stopped after %0d words, before the run ended", what, taken));
    end
    if (status != StOk && length != 0 && taken > start + length)
      fail($sformatf("%s: %0d words taken after the run ended", what, taken - start - length));

    sb_check(job, cpl);
    if (status != StOk) begin
      model_stop_check(job, cpl);
      for (int unsigned i = wmark; i < bus_mark(); i++)
        if (u_mem.store.bursts[i].write && u_mem.store.bursts[i].addr != fw_cpl_base[HealthCtx]
            + 16 * ((fw_cpl_head[HealthCtx] + fw_cpl_size[HealthCtx] - 1) % fw_cpl_size[HealthCtx]))
          fail($sformatf("%s: write of %0d beats at 0x%08h", what, u_mem.store.bursts[i].beats,
                         u_mem.store.bursts[i].addr));
      if (u_key.cfg.beats.size() != key_mark) fail($sformatf("%s: key port beats", what));
    end
    reg_expect(ctx_reg(HealthCtx, CtxCtrl), 32'h1, 32'h1, {what, ": context still enabled"});
    reg_expect(ctx_reg(HealthCtx, CtxStatus), {16'd0, 8'(status), 8'd0}, 32'hFF09,
               {what, ": context STATUS"});

    @(negedge clk);
    health_cutoff = 8'(cutoff);
    health_place = 2'(health_place_of(opcode, start));
    health_pass = cpl.status == StOk && length != 0;
    health_done = cpl.status == StEntropy || health_pass;
    @(negedge clk);
    health_done = 1'b0;
    tag++;
  endtask

  task automatic test_entropy_err();
    int unsigned tag;
    int unsigned low_cutoffs[3] = '{0, 1, 2};
    cycle_budget = 1000000;
    load_cases();
    reg_poll(RegStatus, 32'h8, 32'h0, 20000, "zeroization after reset");
    put_param(HealthCtx, 0, param_small);
    ctx_open(HealthCtx, 16, 16);
    u_mem.cfg.backpressure(80);
    tag = 32'hE700_0000;

    // ek for the encapsulations
    health_job(OpKeygen, 16, 0, 0, StOk, tag);

    // 0 and 1 act as 2, so any two equal words in a row stop the job
    foreach (low_cutoffs[i]) begin
      health_job(OpKeygen, low_cutoffs[i], 0, 0, StOk, tag);
      health_job(OpKeygen, low_cutoffs[i], $urandom_range(HealthReseedWords - 2, 1), 2, StEntropy,
                 tag);
      health_job(OpKeygen, low_cutoffs[i],
                 $urandom_range(HealthKeygenDraws - 2, HealthReseedWords), 2, StEntropy, tag);
      health_job(OpEncaps, low_cutoffs[i],
                 $urandom_range(HealthEncapsDraws - 2, HealthReseedWords), 2, StEntropy, tag);
    end

    // 16, the reset value, with a run of 15 that passes in the reseed and into the first draw
    health_job(OpKeygen, 16, $urandom_range(9, 1), 15, StOk, tag);
    health_job(OpKeygen, 16, 12, 15, StOk, tag);
    health_job(OpKeygen, 16, $urandom_range(HealthReseedWords - 16, 1), 16, StEntropy, tag);
    health_job(OpKeygen, 16, $urandom_range(HealthKeygenDraws - 16, HealthReseedWords), 16,
               StEntropy, tag);

    // further reseeds give the words that longer runs need
    reg_write(RegReseedLimit, 32'd16);
    health_job(OpEncaps, 16, $urandom_range(HealthEncapsDraws - 1, HealthReseedWords), 16,
               StEntropy, tag);

    // 255, its longest run passing once the draws are done
    health_job(OpKeygen, 255, HealthKeygenDraws, 254, StOk, tag);
    health_job(OpEncaps, 255, HealthEncapsDraws, 254, StOk, tag);
    health_job(OpKeygen, 255, $urandom_range(HealthReseedWords - 1, 1), 255, StEntropy, tag);
    health_job(OpKeygen, 255, $urandom_range(HealthKeygenDraws - 1, HealthReseedWords), 255,
               StEntropy, tag);
    health_job(OpEncaps, 255, $urandom_range(HealthEncapsDraws - 1, HealthReseedWords), 255,
               StEntropy, tag);
    reg_write(RegReseedLimit, ResetReseedLimit);
    reg_write(RegEntropyCutoff, 32'd16);
  endtask

  // doorbells around the admission that follows a held completion
  localparam int unsigned RaceHeld = 2;
  localparam int unsigned RaceCtx = 3;
  localparam int unsigned RaceOther = 5;
  localparam int unsigned RaceAlone = 0;
  localparam int unsigned RaceSecond = 1;
  localparam int unsigned RaceOwn = 2;
  localparam int unsigned RaceSeveral = 3;

  typedef struct {
    int unsigned kind;
    int offset;
    longint relative;
    bit seen;
    bit wrap;
  } race_point_t;

  // descriptors posted and not yet completed, per context in ring order
  int unsigned race_slots[NumCtx][$];
  int unsigned race_tags[NumCtx][$];
  logic race_done = 1'b0;
  logic [2:0] race_kind = '0;
  logic race_seen = 1'b0;
  logic race_window = 1'b0;
  logic race_wrap = 1'b0;
  logic race_boundary = 1'b0;

  task automatic race_post(input int unsigned ctx, input bit ring, inout int unsigned tag);
    int unsigned slot;
    post(ctx, quick_desc(ctx, tag), slot, ring);
    race_slots[ctx].push_back(slot);
    race_tags[ctx].push_back(tag);
    tag++;
  endtask

  // records of every posted descriptor, each once and in ring order
  task automatic race_records(input int unsigned ctx, input string what);
    dpk_tb_cpl_t cpl;
    while (race_tags[ctx].size() != 0) begin
      wait_cpl(ctx, cpl, 20000);
      expect_cpl(cpl, ctx, race_tags[ctx][0], StDesc, 0, race_slots[ctx][0], what);
      void'(race_tags[ctx].pop_front());
      void'(race_slots[ctx].pop_front());
    end
  endtask

  // descriptor fetches since mark, as contexts and slots in the order of their addresses
  function automatic void race_fetches(input int unsigned mark, output int unsigned ctxs[$],
                                       output int unsigned slots[$],
                                       output longint unsigned cycles[$]);
    ctxs.delete();
    slots.delete();
    cycles.delete();
    for (int unsigned i = mark; i < fetch_addrs.size(); i++) begin
      int owner;
      owner = ring_owner(fetch_addrs[i]);
      if (owner < 0) continue;
      ctxs.push_back(owner);
      slots.push_back((fetch_addrs[i] - fw_desc_base[owner]) / 128);
      cycles.push_back(fetch_cycles[i]);
    end
  endfunction

  // each descriptor of a context fetched once, in the order it was posted
  function automatic void race_expect_fetches(input int unsigned ctx, input int unsigned posted[$],
                                              input int unsigned ctxs[$],
                                              input int unsigned slots[$], input string what);
    int unsigned seen[$];
    bit same;
    string fetched;
    string expected;
    foreach (ctxs[i]) if (ctxs[i] == ctx) seen.push_back(slots[i]);
    same = seen.size() == posted.size();
    foreach (seen[i]) if (i < posted.size() && seen[i] != posted[i]) same = 1'b0;
    if (same) return;
    fetched = "";
    expected = "";
    foreach (seen[i]) fetched = {fetched, $sformatf(" %0d", seen[i])};
    foreach (posted[i]) expected = {expected, $sformatf(" %0d", posted[i])};
    fail($sformatf("%s: context %0d fetched slots%s, posted%s", what, ctx, fetched, expected));
  endfunction

  function automatic int race_first(input int unsigned ctx, input int unsigned ctxs[$],
                                    input int unsigned after);
    for (int unsigned i = after; i < ctxs.size(); i++) if (ctxs[i] == ctx) return i;
    return -1;
  endfunction

  // One descriptor of the held context has its record written and its response held. The
  // response is released, and offset cycles later (earlier where negative) the doorbells of the
  // kind are written.
  task automatic race_point(input int unsigned kind, input int offset, inout int unsigned tag,
                            output race_point_t p);
    int unsigned mark;
    int unsigned beats;
    int unsigned responses;
    int unsigned target;
    int unsigned tails[$];
    int unsigned posted[NumCtx][$];
    int unsigned ctxs[$];
    int unsigned slots[$];
    longint unsigned cycles[$];
    longint unsigned bell_accept;
    longint unsigned bell_done;
    longint unsigned b_cycle;
    string what;
    int first_race;
    int first_other;
    what = $sformatf("doorbell kind %0d offset %0d", kind, offset);
    p.kind = kind;
    p.offset = offset;
    p.wrap = 1'b0;
    p.seen = 1'b0;
    mark = fetch_addrs.size();

    u_mem.cfg.b_valid_pct = 0;
    beats = u_mem.store.wbeats.size();
    race_post(RaceHeld, 1'b1, tag);
    posted[RaceHeld].push_back(race_slots[RaceHeld][$]);
    wait_record_beats(beats, what);
    race_post(RaceOther, 1'b1, tag);
    posted[RaceOther].push_back(race_slots[RaceOther][$]);

    target = kind == RaceOwn ? RaceHeld : RaceCtx;
    if (kind == RaceSecond) begin
      race_post(RaceCtx, 1'b1, tag);
      posted[RaceCtx].push_back(race_slots[RaceCtx][$]);
    end
    for (int unsigned i = 0; i < (kind == RaceSeveral ? 3 : 1); i++) begin
      race_post(target, 1'b0, tag);
      posted[target].push_back(race_slots[target][$]);
      if (fw_desc_tail[target] == 0) p.wrap = 1'b1;
      tails.push_back(fw_desc_tail[target]);
    end

    // the first of several doorbells is written twice, which must not fetch anything again
    if (kind == RaceSeveral) tails.push_front(tails[0]);
    wait_cycles(4);

    responses = axi_b_cycles.size();
    bell_accept = 0;
    bell_done = 0;
    fork
      begin
        logic [1:0] resp;
        repeat (offset > 0 ? offset + 1 : 1) @(negedge clk);
        foreach (tails[i]) begin
          u_axil.write32(ctx_reg(target, CtxDescTail), tails[i], resp, 4'hF, 1'b1);
          if (resp !== RespOkay) fail($sformatf("%s: doorbell answered %b", what, resp));
          if (i == 0) begin
            bell_accept = port_write_cycle();
            bell_done = port_b_cycle;
          end
        end
      end
      begin
        repeat (offset < 0 ? 1 - offset : 1) @(negedge clk);
        u_mem.cfg.b_valid_pct = 100;
      end
    join
    while (axi_b_cycles.size() == responses) @(posedge clk);
    b_cycle = axi_b_cycles[responses];
    p.relative = longint'(bell_accept) - longint'(b_cycle);

    race_records(RaceHeld, what);
    race_records(RaceOther, what);
    race_records(RaceCtx, what);
    wait_cycles(20);
    race_fetches(mark, ctxs, slots, cycles);
    foreach (posted[c]) race_expect_fetches(c, posted[c], ctxs, slots, what);
    if (ctxs.size() == 0 || ctxs[0] != RaceHeld) begin
      fail({what, ": the held descriptor was not fetched first"});
      return;
    end

    // round robin resumes after the held context, so a pending doorbell context goes first
    first_race = race_first(target, ctxs, 1);
    first_other = race_first(RaceOther, ctxs, 1);
    if (first_race < 0 || first_other < 0) return;
    p.seen = first_race < first_other;
    case (kind)
      RaceSecond: begin
        if (ctxs.size() != 4 || ctxs[1] != RaceCtx || ctxs[2] != RaceOther || ctxs[3] != RaceCtx)
          fail({what, ": contexts not fetched in the order 2, 3, 5, 3"});
      end
      RaceOwn: begin
        if (p.seen) fail({what, ": the held context went ahead of a pending one"});
      end
      default: begin
        if (bell_done <= b_cycle && !p.seen)
          fail($sformatf("%s: doorbell answered %0d cycles before the record response, yet missed",
                         what, b_cycle - bell_done));
        if (bell_accept > cycles[first_other] && p.seen)
          fail({what, ": a doorbell after the other context's fetch still went first"});
      end
    endcase

    @(negedge clk);
    race_kind = 3'(kind);
    race_seen = p.seen;
    race_window = bell_done > b_cycle && bell_accept <= cycles[first_other];
    race_wrap = p.wrap;
    race_done = 1'b1;
    @(negedge clk);
    race_done = 1'b0;
  endtask

  // records taken as they come, checked against the next descriptor posted
  task automatic race_consume(input int unsigned ctx, input string what);
    logic [31:0] data;
    dpk_tb_cpl_t cpl;
    reg_read(ctx_reg(ctx, CtxCplTail), data);
    while (data[15:0] != 16'(fw_cpl_head[ctx])) begin
      if (race_tags[ctx].size() == 0) begin
        fail($sformatf("%s: context %0d wrote a record with nothing posted", what, ctx));
        return;
      end
      wait_cpl(ctx, cpl, 100);
      expect_cpl(cpl, ctx, race_tags[ctx][0], StDesc, 0, race_slots[ctx][0], what);
      void'(race_tags[ctx].pop_front());
      void'(race_slots[ctx].pop_front());
      reg_read(ctx_reg(ctx, CtxCplTail), data);
    end
  endtask

  // Posts, doorbells and record reads in random order on four contexts under backpressure, one
  // with room for a single record, so that it is skipped while its record waits.
  task automatic race_random(input int unsigned steps, inout int unsigned tag);
    int unsigned ctx_list[4] = '{0, 7, 8, 14};
    int unsigned posted[NumCtx][$];
    int unsigned ctxs[$];
    int unsigned slots[$];
    longint unsigned cycles[$];
    int unsigned mark;
    u_mem.cfg.backpressure(70);
    foreach (ctx_list[i]) ctx_open(ctx_list[i], 4, i == 3 ? 2 : 4);
    mark = fetch_addrs.size();
    for (int unsigned step = 0; step < steps; step++) begin
      int unsigned c;
      c = ctx_list[$urandom_range(3)];
      case ($urandom_range(9))
        0, 1, 2, 3: begin
          if (race_tags[c].size() < 3) begin
            race_post(c, $urandom_range(1), tag);
            posted[c].push_back(race_slots[c][$]);
          end
        end
        4, 5: doorbell(c);
        6, 7, 8: race_consume(c, "random doorbells");
        default: wait_cycles($urandom_range(40));
      endcase
    end
    foreach (ctx_list[i]) doorbell(ctx_list[i]);
    foreach (ctx_list[i]) race_records(ctx_list[i], "random doorbells");
    wait_cycles(20);
    race_fetches(mark, ctxs, slots, cycles);
    foreach (ctx_list[i])
      race_expect_fetches(ctx_list[i], posted[ctx_list[i]], ctxs, slots, "random doorbells");
    foreach (ctx_list[i]) expect_quiet(ctx_list[i], 10, "random doorbells");
    $display("doorbell_race: %0d descriptors in the random phase", ctxs.size());
    @(negedge clk);
    race_kind = 3'd4;
    race_done = 1'b1;
    @(negedge clk);
    race_done = 1'b0;
  endtask

  task automatic test_doorbell_race();
    race_point_t points[$];
    race_point_t p;
    int unsigned tag;
    int unsigned seen;
    cycle_budget = 600000;
    reg_poll(RegStatus, 32'h8, 32'h0, 20000, "zeroization after reset");
    u_mem.cfg.zero_wait();
    ctx_open(RaceHeld, 8, 8);
    ctx_open(RaceCtx, 4, 8);
    ctx_open(RaceOther, 8, 8);
    tag = 32'hDB00_0000;

    // an empty context rung around the admission, another one pending behind it
    seen = 0;
    for (int offset = -6; offset <= 14; offset++) begin
      race_point(RaceAlone, offset, tag, p);
      points.push_back(p);
      if (p.seen) seen++;
      $display("doorbell race: offset %0d, doorbell %0d cycles from the record response, %s",
               offset, p.relative, p.seen ? "admitted first" : "admitted after the other context");
    end
    for (int i = 1; i < points.size(); i++)
      for (int j = i; j > 0 && points[j].relative < points[j-1].relative; j--) begin
        race_point_t swap;
        swap = points[j];
        points[j] = points[j-1];
        points[j-1] = swap;
      end
    for (int i = 1; i < points.size(); i++) begin
      if (points[i].relative != points[i-1].relative && points[i].seen && !points[i-1].seen)
        fail($sformatf("doorbell %0d cycles from the record response missed, %0d cycles seen",
                       points[i-1].relative, points[i].relative));
      if (points[i-1].seen && !points[i].seen && points[i].relative == points[i-1].relative + 1)
      begin
        @(negedge clk);
        race_boundary = 1'b1;
        @(negedge clk);
        race_boundary = 1'b0;
      end
    end
    if (seen == 0 || seen == points.size())
      fail($sformatf("the sweep did not reach both sides of the admission, %0d of %0d seen", seen,
                     points.size()));

    // a second descriptor on a pending context, the held context's own next one, and three
    // doorbells in a row
    for (int offset = -4; offset <= 8; offset++) race_point(RaceSecond, offset, tag, p);
    for (int offset = -4; offset <= 8; offset++) race_point(RaceOwn, offset, tag, p);
    for (int offset = -10; offset <= 4; offset += 2) race_point(RaceSeveral, offset, tag, p);

    race_random(600, tag);
  endtask
`endif
