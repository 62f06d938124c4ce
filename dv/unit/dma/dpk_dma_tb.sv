module dpk_dma_tb;

  import dpk_pkg::*;

  localparam int unsigned MemWords = 16384;
  localparam logic [31:0] ReadRegion = 32'h0000_0000;
  localparam logic [31:0] WriteRegion = 32'h0001_0000;
  localparam int unsigned RegionBytes = 32'h1_0000;
  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned ReadLatency = 32;
  localparam int unsigned SlowLatency = 48;
  localparam int unsigned LongReadsGoal = 8;

  typedef struct {
    logic        write;
    logic        share;
    logic [31:0] addr;
    int unsigned bytes;
    logic        key;
    logic [1:0]  err;
    dpk_window_t window;
    dpk_window_t window_setting;
  } cmd_t;

  typedef struct {
    logic       key;
    logic       share;
    logic [7:0] strb;
  } beat_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } word_t;

  logic clk, rst_n;
  logic en, clear, alarm, gate_next;
  logic cmd_valid, cmd_ready, done, busy;
  dpk_dma_cmd_t cmd;
  logic [1:0] err;
  dpk_window_t window;
  dpk_window_t window_setting;
  dpk_strm_t rd_strm[2];
  logic [1:0] rd_ready;
  dpk_strm_t wr_strm[2];
  logic [1:0] wr_ready;
  logic [7:0] key_strb;
  logic key_share;

  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready, arvalid, arready;
  logic rvalid, rready, rlast;
  logic [3:0] awid, bid, arid, rid;
  logic [31:0] awaddr, araddr;
  logic [7:0] awlen, arlen, wstrb;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [63:0] wdata, rdata;

  // the fixed attributes are checked by the bound bus checker
  logic unused_attributes;
  assign unused_attributes = ^{awsize, arsize, awprot, arprot, awburst, arburst, awcache, arcache};

  // testbench state
  cmd_t cmd_queue[$];
  logic [1:0] done_expected[$];
  word_t read_expected[2][$];
  word_t write_source[2][$];
  beat_t beat_expected[$];
  logic [7:0] shadow[MemWords*8];
  int unsigned rd_ready_pct;
  int unsigned wr_valid_pct;
  int unsigned partial_pct;
  int unsigned partial_beats;
  int unsigned errors;
  bit producer_flush;
  bit live;
  int unsigned commands_done;
  longint cycle;

  // throughput probes
  longint r_first, r_last, w_first, w_last;
  int unsigned r_beats, w_beats, empty_beats, overtaken;
  logic aw_order[$];
  int reads_out, most_reads;

  // cover points of the test plan
  int unsigned ar_lengths[16], aw_lengths[16], page_splits[2], id_changes[2], resp_codes[4];
  int unsigned drain_mix[3];
  logic last_arid;
  int unsigned key_beats, key_partial, key_splits, key_drained;
  bit draining;

  initial clk = 1'b0;
  always #5 clk = !clk;

  dpk_dma u_dma (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .seq_dma_en_i       (en),
      .seq_dma_gate_next_i(gate_next),
      .seq_dma_clear_i    (clear),
      .alarm_i            (alarm),
      .cmd_valid_i        (cmd_valid),
      .cmd_i              (cmd),
      .cmd_ready_o        (cmd_ready),
      .done_o             (done),
      .busy_o             (busy),
      .err_o              (err),
      .window_i           (window),
      .dma_rd_strm0_o     (rd_strm[0]),
      .dma_rd_strm1_o     (rd_strm[1]),
      .rd_ready0_i        (rd_ready[0]),
      .rd_ready1_i        (rd_ready[1]),
      .wr_strm0_i         (wr_strm[0]),
      .wr_strm1_i         (wr_strm[1]),
      .dma_wr_ready0_o    (wr_ready[0]),
      .dma_wr_ready1_o    (wr_ready[1]),
      .m_axi_awvalid_o    (awvalid),
      .m_axi_awready_i    (awready),
      .m_axi_awid_o       (awid),
      .m_axi_awaddr_o     (awaddr),
      .m_axi_awlen_o      (awlen),
      .m_axi_awsize_o     (awsize),
      .m_axi_awburst_o    (awburst),
      .m_axi_awcache_o    (awcache),
      .m_axi_awprot_o     (awprot),
      .m_axi_wvalid_o     (wvalid),
      .m_axi_wready_i     (wready),
      .m_axi_wdata_o      (wdata),
      .m_axi_wstrb_o      (wstrb),
      .m_axi_wlast_o      (wlast),
      .m_axi_bvalid_i     (bvalid),
      .m_axi_bready_o     (bready),
      .m_axi_bid_i        (bid),
      .m_axi_bresp_i      (bresp),
      .m_axi_arvalid_o    (arvalid),
      .m_axi_arready_i    (arready),
      .m_axi_arid_o       (arid),
      .m_axi_araddr_o     (araddr),
      .m_axi_arlen_o      (arlen),
      .m_axi_arsize_o     (arsize),
      .m_axi_arburst_o    (arburst),
      .m_axi_arcache_o    (arcache),
      .m_axi_arprot_o     (arprot),
      .m_axi_rvalid_i     (rvalid),
      .m_axi_rready_o     (rready),
      .m_axi_rid_i        (rid),
      .m_axi_rdata_i      (rdata),
      .m_axi_rresp_i      (rresp),
      .m_axi_rlast_i      (rlast),
      .dma_host_key_strb_o (key_strb),
      .dma_host_key_share_o(key_share)
  );

  dpk_dma_mem #(
      .Words(MemWords)
  ) u_mem (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .axi_awvalid_i(awvalid),
      .axi_awready_o(awready),
      .axi_awid_i   (awid),
      .axi_awaddr_i (awaddr),
      .axi_awlen_i  (awlen),
      .axi_wvalid_i (wvalid),
      .axi_wready_o (wready),
      .axi_wdata_i  (wdata),
      .axi_wstrb_i  (wstrb),
      .axi_wlast_i  (wlast),
      .axi_bvalid_o (bvalid),
      .axi_bready_i (bready),
      .axi_bid_o    (bid),
      .axi_bresp_o  (bresp),
      .axi_arvalid_i(arvalid),
      .axi_arready_o(arready),
      .axi_arid_i   (arid),
      .axi_araddr_i (araddr),
      .axi_arlen_i  (arlen),
      .axi_rvalid_o (rvalid),
      .axi_rready_i (rready),
      .axi_rid_o    (rid),
      .axi_rdata_o  (rdata),
      .axi_rresp_o  (rresp),
      .axi_rlast_o  (rlast)
  );

  // expected values

  function automatic logic [7:0] strb_of(input int unsigned bytes, input int unsigned index,
                                         input int unsigned words);
    int unsigned tail;
    tail = bytes % 8;
    if ((index != words - 1) || (tail == 0)) return 8'hff;
    return 8'((1 << tail) - 1);
  endfunction

  function automatic logic [63:0] shadow_word(input int unsigned word);
    logic [63:0] value;
    for (int b = 0; b < 8; b++) value[8*b+:8] = shadow[word*8+b];
    return value;
  endfunction

  function automatic bit in_window(input logic [31:0] addr, input int unsigned bytes);
    if (!window_setting.check) return 1'b1;
    if (window_setting.limit <= window_setting.base) return 1'b0;
    return (addr >= window_setting.base) &&
        ((longint'(addr) + longint'(bytes)) <= longint'(window_setting.limit));
  endfunction

  // queues one command with its expected completion, read words and write source words
  task automatic queue_cmd(input logic write, input logic share, input logic [31:0] addr,
                           input int unsigned bytes, input logic key = 1'b0);
    cmd_t c;
    int unsigned words, first;
    bit faulted;
    words = (bytes + 7) / 8;
    first = addr >> 3;
    c.write = write;
    c.share = share;
    c.addr = addr;
    c.bytes = bytes;
    c.key = key;
    c.err = 2'b00;
    c.window = window_setting;
    if (!in_window(addr, bytes)) begin
      c.err = 2'b10;
    end else if (!write) begin
      faulted = 1'b0;
      for (int unsigned i = 0; i < words; i++) begin
        if (u_mem.fault[first+i] != 2'b00) faulted = 1'b1;
        // a faulted command delivers only the words ahead of its first bad beat
        if (!faulted) begin
          read_expected[share].push_back('{data: shadow_word(first + i),
                                         strb: strb_of(bytes, i, words), last: (i == words - 1)});
        end
      end
      c.err = {1'b0, faulted};
    end else begin
      faulted = 1'b0;
      for (int unsigned i = 0; i < words; i++) begin
        logic [63:0] data;
        logic [ 7:0] strb;
        logic [ 7:0] stream_strb;
        data = {$urandom, $urandom};

        // a stream strobe may be any pattern, and the unit cuts it to the command's length
        stream_strb = (($urandom % 100) < partial_pct) ? 8'($urandom) : strb_of(bytes, i, words);
        if ((($urandom % 100) < partial_pct) && (i == words - 1)) stream_strb = 8'hff;
        strb = stream_strb & strb_of(bytes, i, words);
        write_source[share].push_back('{data: data, strb: stream_strb, last: (i == words - 1)});
        beat_expected.push_back('{key: key, share: share, strb: strb});
        if (u_mem.fault[first+i] != 2'b00) begin
          faulted = 1'b1;
        end else begin
          for (int b = 0; b < 8; b++) if (strb[b]) shadow[(first+i)*8+b] = data[8*b+:8];
        end
      end
      c.err = {1'b0, faulted};
      if (key && ((addr % 4096) + bytes > 4096)) key_splits++;
    end
    cmd_queue.push_back(c);
  endtask

  // command driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd <= '0;
      window <= '0;
    end else begin
      if (producer_flush) begin
        cmd_valid <= 1'b0;
      end else if (!cmd_valid || cmd_ready) begin
        if (cmd_queue.size() != 0) begin
          cmd_t c;
          c = cmd_queue.pop_front();
          cmd_valid <= 1'b1;
          cmd <= '{
              write: c.write,
              share: c.share,
              addr: c.addr,
              bytes: ByteLenW'(c.bytes),
              key: c.key
          };
          window <= c.window;
          done_expected.push_back(c.err);
        end else begin
          cmd_valid <= 1'b0;
        end
      end
    end
  end

  // completions
  always @(posedge clk) begin
    if (rst_n && done) begin
      if (done_expected.size() == 0) begin
        $error("unexpected done");
        errors++;
      end else begin
        logic [1:0] expected;
        expected = done_expected.pop_front();
        if (err !== expected) begin
          $error("command %0d: err %b, expected %b", commands_done, err, expected);
          errors++;
        end
        commands_done++;
      end
    end
  end

  // read consumers
  for (genvar d = 0; d < 2; d++) begin : g_consumer
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ready[d] <= 1'b0;
      end else begin
        if (rd_strm[d].valid && rd_ready[d]) begin
          if (read_expected[d].size() == 0) begin
            $error("share %0d: unexpected read word %h", d, rd_strm[d].data);
            errors++;
          end else begin
            word_t expected;
            expected = read_expected[d].pop_front();
            if ((rd_strm[d].data !== expected.data) || (rd_strm[d].strb !== expected.strb) ||
                (rd_strm[d].last !== expected.last)) begin
              $error("share %0d: read %h/%h/%b, expected %h/%h/%b", d, rd_strm[d].data,
                     rd_strm[d].strb, rd_strm[d].last, expected.data, expected.strb, expected.last);
              errors++;
            end
          end
        end
        rd_ready[d] <= ($urandom % 100) < rd_ready_pct;
      end
    end

    // write producers
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_strm[d] <= '0;
      end else begin
        if (wr_strm[d].valid && wr_ready[d]) void'(write_source[d].pop_front());
        if (producer_flush) begin
          wr_strm[d] <= '0;
        end else if (!wr_strm[d].valid || wr_ready[d]) begin
          if ((write_source[d].size() != 0) && (($urandom % 100) < wr_valid_pct)) begin
            wr_strm[d] <= '{
                valid: 1'b1,
                last: write_source[d][0].last,
                strb: write_source[d][0].strb,
                data: write_source[d][0].data
            };
          end else begin
            wr_strm[d] <= '0;
          end
        end
      end
    end
  end

  // bus monitors
  bit trace = $test$plusargs("trace");

  always @(posedge clk) begin
    cycle++;
    // the unit's clock gate closes while no read is outstanding, so only a waiting beat counts
    if (rst_n && live && en && rvalid && !rready) begin
      $error("read data channel stalled");
      errors++;
    end
    if (!rst_n && (cmd_ready || (wr_ready != '0) || rready || bready || arvalid || awvalid ||
                   wvalid || rd_strm[0].valid || rd_strm[1].valid || done)) begin
      $error("port active in reset");
      errors++;
    end
    live = rst_n;
    if (trace) begin
      if (arvalid && arready) $display("%0d AR id %0d addr %h len %0d", cycle, arid, araddr, arlen);
      if (rvalid && rready) $display("%0d R id %0d last %b resp %0d", cycle, rid, rlast, rresp);
      if (awvalid && awready) $display("%0d AW id %0d addr %h len %0d", cycle, awid, awaddr, awlen);
      if (wvalid && wready) $display("%0d W last %b strb %h", cycle, wlast, wstrb);
      if (bvalid && bready) $display("%0d B id %0d resp %0d", cycle, bid, bresp);
      if (done) $display("%0d done err %b", cycle, err);
    end
    if (rvalid && rready) begin
      if (r_first < 0) r_first = cycle;
      r_last = cycle;
      r_beats++;
    end
    if (!rst_n) aw_order.delete();
    if (!rst_n) reads_out = 0;
    else
      reads_out = reads_out + ((arvalid && arready) ? 1 : 0) - ((rvalid && rready && rlast) ? 1 : 0);
    if (reads_out > most_reads) most_reads = reads_out;
    if (awvalid && awready) aw_order.push_back(awid[0]);
    if (arvalid && arready) begin
      ar_lengths[arlen[3:0]]++;
      if (((32'(araddr[11:0]) + 32'(arlen) * 8 + 8) == 4096) && (arlen != 15)) page_splits[0]++;
      if (arid[0] != last_arid) id_changes[arid[0]]++;
      last_arid = arid[0];
    end
    if (awvalid && awready) begin
      aw_lengths[awlen[3:0]]++;
      if (((32'(awaddr[11:0]) + 32'(awlen) * 8 + 8) == 4096) && (awlen != 15)) page_splits[1]++;
    end
    if (rvalid && rready && rresp[1]) resp_codes[{1'b0, rresp[0]}]++;
    if (bvalid && bready && bresp[1]) resp_codes[{1'b1, bresp[0]}]++;
    if (bvalid && bready) begin
      // a response that overtakes an older burst of the other ID
      foreach (aw_order[i]) begin
        if (aw_order[i] == bid[0]) begin
          if (i != 0) overtaken++;
          aw_order.delete(i);
          break;
        end
      end
    end
    if (wvalid && wready) begin
      if (wstrb == '0) empty_beats++;
      if ((wstrb != '0) && ((wstrb & (wstrb + 1'b1)) != '0)) partial_beats++;
      if (w_first < 0) w_first = cycle;
      w_last = cycle;
      w_beats++;
    end

    // key strobes: exactly the strobes of each W beat of a key command that the bus takes, in the
    // order the testbench queued the writes, where a drain may end the started bursts with empty
    // strobes
    if (wvalid && wready && rst_n) begin
      if (beat_expected.size() == 0) begin
        $error("W beat without a queued write");
        errors++;
      end else begin
        beat_t beat;
        beat = beat_expected.pop_front();
        if ((wstrb !== beat.strb) && !(draining && (wstrb == '0))) begin
          $error("W strobes %h, expected %h", wstrb, beat.strb);
          errors++;
        end
        if (key_strb !== (beat.key ? wstrb : 8'h00)) begin
          $error("key strobes %h on a W beat with strobes %h of a %s write", key_strb, wstrb,
                 beat.key ? "key" : "plain");
          errors++;
        end
        if (beat.key && (key_strb != '0) && (key_share !== beat.share)) begin
          $error("key beat of share %0d reported in share %0d", beat.share, key_share);
          errors++;
        end
        if (beat.key) begin
          key_beats++;
          if ((wstrb != '0) && (wstrb != 8'hff)) key_partial++;
          if (draining) key_drained++;
        end
      end
    end else if (key_strb !== '0) begin
      $error("key strobes %h without a W handshake", key_strb);
      errors++;
    end
  end

  // helpers

  task automatic fill_memory();
    for (int unsigned w = 0; w < MemWords; w++) begin
      logic [63:0] value;
      value = {$urandom, $urandom};
      u_mem.mem[w] = value;
      u_mem.fault[w] = 2'b00;
      for (int b = 0; b < 8; b++) shadow[w*8+b] = value[8*b+:8];
    end
  endtask

  task automatic wait_idle();
    int unsigned count;
    count = 0;
    while ((cmd_queue.size() != 0) || cmd_valid || (done_expected.size() != 0) ||
           (read_expected[0].size() != 0) || (read_expected[1].size() != 0) ||
           u_mem.busy() || arvalid || awvalid || wvalid) begin
      @(posedge clk);
      count++;
      if (count > TimeoutCycles) begin
        $fatal(1, "timeout: %0d commands queued, %0d completions and %0d/%0d words pending",
               cmd_queue.size(), done_expected.size(), read_expected[0].size(),
               read_expected[1].size());
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic check_memory(input string phase);
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned w = 0; w < MemWords; w++) begin
      if (u_mem.mem[w] !== shadow_word(w)) begin
        if (mismatches < 8) begin
          $error("%s: memory word %0h is %h, expected %h", phase, w * 8, u_mem.mem[w], shadow_word(
                 w));
        end
        mismatches++;
      end
    end
    errors += mismatches;
  endtask

  function automatic logic [31:0] near_page_end(input logic [31:0] region, input int unsigned span);
    int unsigned page, back;
    page = 1 + ($urandom % ((RegionBytes / 4096) - 2));
    back = $urandom % (span + 1);
    return region + page * 4096 - (back & ~32'h7);
  endfunction

  task automatic random_commands(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      logic write, share, key;
      int unsigned bytes;
      write = 1'($urandom % 2);
      share = 1'($urandom % 2);
      key = ($urandom % 3) == 0;
      bytes = 1 + ($urandom % 300);
      queue_cmd(write, share, near_page_end(write ? WriteRegion : ReadRegion, 320), bytes, key);
    end
  endtask

  task automatic set_window(input logic check, input logic [31:0] base, input logic [31:0] limit);
    window_setting = '{check: check, base: base, limit: limit};
  endtask

  // words held in the read buffer rams
  function automatic int unsigned read_ram_words();
    int unsigned used;
    used = 0;
    for (int unsigned i = 0; i < 64; i++) begin
      if (u_dma.u_rd.g_capture[0].u_buf.u_data.g_banked.g_bank[0].u_macro.mem[i] !== '0) used++;
      if (u_dma.u_rd.g_capture[0].u_buf.u_data.g_banked.g_bank[1].u_macro.mem[i] !== '0) used++;
      if (u_dma.u_rd.g_capture[1].u_buf.u_data.g_banked.g_bank[0].u_macro.mem[i] !== '0) used++;
      if (u_dma.u_rd.g_capture[1].u_buf.u_data.g_banked.g_bank[1].u_macro.mem[i] !== '0) used++;
    end
    return used;
  endfunction

  // phases

  task automatic phase_zero_wait();
    u_mem.stall_pct = 0;
    u_mem.b_delay_max = 0;
    rd_ready_pct = 100;
    wr_valid_pct = 100;
    for (int unsigned bytes = 1; bytes <= 300; bytes += 23) begin
      queue_cmd(1'b0, bytes[0], near_page_end(ReadRegion, 160), bytes);
      queue_cmd(1'b1, bytes[1], near_page_end(WriteRegion, 160), bytes);
    end
    random_commands(60);
    wait_idle();
    check_memory("zero wait");
    $display("zero wait: %0d commands done", commands_done);
  endtask

  task automatic phase_throughput(input int unsigned latency);
    longint span;
    u_mem.r_latency = latency;
    u_mem.stall_pct = 0;
    rd_ready_pct = 100;
    wr_valid_pct = 100;

    r_first = -1;
    r_beats = 0;
    queue_cmd(1'b0, 1'b0, ReadRegion + 32'h1000, 4096);
    wait_idle();
    span = r_last - r_first + 1;
    $display("read throughput at a latency of %0d: %0d beats in %0d cycles", latency, r_beats,
             span);
    if ((r_beats != 512) || (span != 512)) begin
      $error("read throughput below one beat per cycle");
      errors++;
    end

    // the producer fills the buffer ahead of the command, as a stream source does
    w_first = -1;
    w_beats = 0;
    queue_cmd(1'b1, 1'b1, WriteRegion + 32'h2000, 4096);
    wait_idle();
    span = w_last - w_first + 1;
    $display("write throughput: %0d beats in %0d cycles", w_beats, span);
    if ((w_beats != 512) || (span != 512)) begin
      $error("write throughput below one beat per cycle");
      errors++;
    end

    // both directions at once
    r_first = -1;
    r_beats = 0;
    w_first = -1;
    w_beats = 0;
    queue_cmd(1'b1, 1'b0, WriteRegion + 32'h4000, 4096);
    queue_cmd(1'b0, 1'b1, ReadRegion + 32'h5000, 4096);
    wait_idle();
    $display(
        "both ways: reads %0d beats in %0d cycles, writes %0d beats in %0d cycles, %0d cycles apart",
        r_beats, r_last - r_first + 1, w_beats, w_last - w_first + 1, r_first - w_first);
    if ((r_beats != 512) || (r_last - r_first + 1 != 512) || (w_beats != 512) ||
        (w_last - w_first + 1 != 512) || (r_first - w_first > 32) || (w_first - r_first > 32)) begin
      $error("reads and writes do not run together at one beat per cycle");
      errors++;
    end
    check_memory("throughput");
    u_mem.r_latency = ReadLatency;
  endtask

  task automatic phase_backpressure();
    u_mem.stall_pct = 30;
    u_mem.b_delay_max = 12;
    rd_ready_pct = 60;
    wr_valid_pct = 70;
    random_commands(80);
    wait_idle();

    // short writes of alternating shares with slow responses, so responses of the two IDs mix
    u_mem.b_delay_max = 40;
    for (int unsigned i = 0; i < 24; i++) begin
      queue_cmd(1'b1, i[0], WriteRegion + 32'h9000 + 128 * i, 8 + 8 * ($urandom % 8));
    end
    wait_idle();
    check_memory("backpressure");
    $display("backpressure: %0d commands done", commands_done);
  endtask

  // a slow consumer fills the read buffers, so bursts must wait for room
  task automatic phase_slow_consumer();
    u_mem.stall_pct = 0;
    u_mem.b_delay_max = 0;
    rd_ready_pct = 4;
    wr_valid_pct = 100;
    for (int unsigned i = 0; i < 6; i++) begin
      queue_cmd(1'b0, i[0], near_page_end(ReadRegion, 320), 200 + ($urandom % 100));
    end
    wait_idle();
    $display("slow consumer: %0d commands done", commands_done);
  endtask

  // a slow memory with short bursts fills all eight read slots
  task automatic phase_in_flight();
    u_mem.stall_pct = 0;
    u_mem.b_delay_max = 0;
    u_mem.r_latency = ReadLatency;
    rd_ready_pct = 100;
    most_reads = 0;
    for (int unsigned i = 0; i < 24; i++) queue_cmd(1'b0, 1'b0, ReadRegion + 32'h7000 + 8 * i, 8);
    for (int unsigned i = 0; i < 12; i++) begin
      queue_cmd(1'b0, 1'b1, ReadRegion + 32'h7ff0 + 16 * i, 16);
    end

    // each of these crosses a page, so eight commands would make sixteen bursts
    for (int unsigned i = 1; i < 13; i++) queue_cmd(1'b0, 1'b0, ReadRegion + 4096 * i - 8, 16);
    wait_idle();
    $display("reads in flight: at most %0d", most_reads);
    if (most_reads != 8) begin
      $error("expected eight reads in flight, saw %0d", most_reads);
      errors++;
    end
  endtask

  // a slow memory with full bursts: eight sixteen-beat reads in flight keep one beat per cycle
  task automatic phase_long_reads();
    longint span;
    u_mem.stall_pct = 0;
    u_mem.b_delay_max = 0;
    u_mem.r_latency = SlowLatency;
    rd_ready_pct = 100;
    wr_valid_pct = 100;
    for (int unsigned share = 0; share < 2; share++) begin
      r_first = -1;
      r_beats = 0;
      queue_cmd(1'b0, 1'(share), ReadRegion + 32'h3000 + 32'h2000 * share, 8192);
      wait_idle();
      span = r_last - r_first + 1;
      $display(
          "read latency %0d cycles, share %0d: %0d beats in %0d cycles, %0d long reads in flight",
          SlowLatency, share, r_beats, span, u_dma.u_axi_chk.long_reads_most);
      if ((r_beats != 1024) || (span != 1024)) begin
        $error("reads below one beat per cycle at a read latency of %0d", SlowLatency);
        errors++;
      end
    end
    if (u_dma.u_axi_chk.long_reads_most < LongReadsGoal) begin
      $error("at most %0d sixteen-beat reads in flight, expected %0d",
             u_dma.u_axi_chk.long_reads_most, LongReadsGoal);
      errors++;
    end
    u_mem.r_latency = ReadLatency;
  endtask

  // slow memory, consumers that stall at random, partial write strobes
  task automatic phase_slow_memory();
    u_mem.stall_pct = 0;
    u_mem.b_delay_max = 8;
    u_mem.r_latency = SlowLatency;
    wr_valid_pct = 90;
    partial_pct = 40;
    for (int unsigned round = 0; round < 4; round++) begin
      rd_ready_pct = 20 + 20 * round;
      for (int unsigned i = 0; i < 6; i++) begin
        queue_cmd(1'b0, 1'($urandom % 2), near_page_end(ReadRegion, 320), 512 + ($urandom % 1024));
      end
      random_commands(30);
      wait_idle();
    end
    u_mem.stall_pct = 25;
    rd_ready_pct = 50;
    random_commands(60);
    wait_idle();
    check_memory("slow memory");
    u_mem.r_latency = ReadLatency;
    $display("slow memory: %0d commands done", commands_done);
  endtask

  // key buffer writes among plain writes and reads, with partial strobes and page crossings
  task automatic phase_key();
    int unsigned partial_before;
    partial_before = partial_pct;
    u_mem.stall_pct = 20;
    u_mem.b_delay_max = 6;
    rd_ready_pct = 80;
    wr_valid_pct = 80;
    partial_pct = 40;

    // both key shares as the sequencer writes them, with other traffic in between
    for (int unsigned i = 0; i < 16; i++) begin
      queue_cmd(1'b1, 1'b0, WriteRegion + 32'hA000 + 64 * i, 32, 1'b1);
      queue_cmd(1'b1, i[0], WriteRegion + 32'hB000 + 128 * i, 8 + 8 * ($urandom % 12));
      queue_cmd(1'b1, 1'b1, WriteRegion + 32'hA020 + 64 * i, 32, 1'b1);
      queue_cmd(1'b0, i[1], near_page_end(ReadRegion, 64), 32, i[2]);
    end
    wait_idle();

    // any length, most of them across a page
    for (int unsigned bytes = 1; bytes <= 300; bytes += 7) begin
      queue_cmd(1'b1, bytes[1], near_page_end(WriteRegion, 64), bytes, 1'b1);
      if (bytes[3]) queue_cmd(1'b1, !bytes[1], near_page_end(WriteRegion, 64), bytes);
    end
    wait_idle();
    check_memory("key");
    partial_pct = partial_before;
    $display("key: %0d commands done", commands_done);
  endtask

  task automatic phase_window();
    int unsigned ar_before, aw_before;
    u_mem.stall_pct = 10;
    u_mem.b_delay_max = 4;
    rd_ready_pct = 100;
    wr_valid_pct = 100;
    set_window(1'b1, 32'h0000_3000, 32'h0001_3000);
    ar_before = u_mem.ar_count;
    aw_before = u_mem.aw_count;

    // below the base, past the end, straddling either edge, and the exact fit
    queue_cmd(1'b0, 1'b0, 32'h0000_2ff8, 8);
    queue_cmd(1'b0, 1'b1, 32'h0000_2ff8, 16);
    queue_cmd(1'b1, 1'b0, 32'h0001_2ff8, 9);
    queue_cmd(1'b1, 1'b1, 32'h0001_2f00, 257);
    queue_cmd(1'b0, 1'b0, 32'h0001_3000, 1);
    wait_idle();
    if ((u_mem.ar_count != ar_before) || (u_mem.aw_count != aw_before)) begin
      $error("window violations reached the bus: %0d reads, %0d writes",
             u_mem.ar_count - ar_before, u_mem.aw_count - aw_before);
      errors++;
    end

    // inside, mixed with violations
    queue_cmd(1'b0, 1'b0, 32'h0000_3000, 300);
    queue_cmd(1'b1, 1'b0, 32'h0001_2f00, 256);
    queue_cmd(1'b1, 1'b1, 32'h0001_2ff8, 8);
    queue_cmd(1'b1, 1'b0, 32'h0001_2f00, 300);
    queue_cmd(1'b0, 1'b1, 32'h0000_2000, 300);
    queue_cmd(1'b0, 1'b1, 32'h0000_ff00, 256);
    wait_idle();

    // empty commands complete at once, and an empty window holds nothing
    ar_before = u_mem.ar_count;
    aw_before = u_mem.aw_count;
    queue_cmd(1'b0, 1'b0, 32'h0000_4000, 0);
    queue_cmd(1'b1, 1'b1, 32'h0001_2000, 0);
    wait_idle();
    set_window(1'b1, 32'h0000_3000, 32'h0000_3000);
    queue_cmd(1'b0, 1'b0, 32'h0000_3000, 0);
    queue_cmd(1'b1, 1'b0, 32'h0000_3000, 8);
    wait_idle();
    set_window(1'b1, 32'h0000_5000, 32'h0000_4000);
    queue_cmd(1'b0, 1'b1, 32'h0000_4800, 8);
    wait_idle();
    if ((u_mem.ar_count != ar_before) || (u_mem.aw_count != aw_before)) begin
      $error("empty commands or an empty window reached the bus");
      errors++;
    end

    // the window travels with its command, so neighbours may use different windows
    for (int unsigned i = 0; i < 12; i++) begin
      set_window(i[0], 32'h0000_3000, 32'h0000_3100);
      queue_cmd(1'b0, i[1], 32'h0000_2f00 + 64 * i, 64);
    end
    wait_idle();

    // no check, so anything goes
    set_window(1'b0, 32'h0000_3000, 32'h0000_3008);
    queue_cmd(1'b0, 1'b0, 32'h0000_0ff0, 64);
    queue_cmd(1'b1, 1'b1, 32'h0001_7ff0, 64);
    wait_idle();
    check_memory("window");
    $display("window: %0d commands done", commands_done);
  endtask

  task automatic phase_bus_errors();
    u_mem.stall_pct = 20;
    u_mem.b_delay_max = 6;
    rd_ready_pct = 80;
    wr_valid_pct = 90;

    // a SLVERR inside a read burst, a DECERR on the first word of a later burst
    u_mem.fault[(32'h0000_5000>>3)+5] = 2'b10;
    u_mem.fault[(32'h0000_6000>>3)] = 2'b11;
    u_mem.fault[(32'h0001_5000>>3)+20] = 2'b10;
    u_mem.fault[(32'h0001_6008>>3)] = 2'b11;
    u_mem.fault[(32'h0001_6800>>3)+3] = 2'b10;
    queue_cmd(1'b0, 1'b0, 32'h0000_4f80, 300);
    queue_cmd(1'b0, 1'b1, 32'h0000_5f00, 280);
    queue_cmd(1'b0, 1'b0, 32'h0000_7000, 100);
    queue_cmd(1'b1, 1'b1, 32'h0001_5000, 250);
    queue_cmd(1'b1, 1'b0, 32'h0001_6000, 17);
    queue_cmd(1'b1, 1'b0, 32'h0001_7000, 40);
    queue_cmd(1'b1, 1'b1, 32'h0001_6800, 290);
    queue_cmd(1'b0, 1'b1, 32'h0000_8000, 40);
    wait_idle();
    check_memory("bus errors");
    for (int unsigned w = 0; w < MemWords; w++) u_mem.fault[w] = 2'b00;
    $display("bus errors: %0d commands done", commands_done);
  endtask

  // mix 0 puts reads and writes in flight, mix 1 reads only, mix 2 writes only
  task automatic phase_drain(input bit use_alarm, input bit fast, input int mix, input bit key);
    int unsigned ar_at, aw_at, ram_left;
    logic [31:0] write_addr;
    ram_left = 0;
    u_mem.stall_pct = fast ? 0 : 40;
    u_mem.b_delay_max = fast ? 0 : 10;
    rd_ready_pct = fast ? 100 : 70;
    wr_valid_pct = 100;
    write_addr = WriteRegion + 32'h4000;

    // single-word reads keep the address generator issuing every cycle
    if (fast && (mix != 2)) begin
      for (int unsigned i = 0; i < 40; i++) queue_cmd(1'b0, 1'b0, ReadRegion + 32'h6000 + 8 * i, 8);
    end
    if (mix != 1) queue_cmd(1'b1, 1'b1, write_addr, 2048, key);
    if (mix != 2) begin
      queue_cmd(1'b0, 1'b0, ReadRegion + 32'h3000, 2048);
      queue_cmd(1'b0, 1'b1, ReadRegion + 32'h5000, 2048);
    end
    repeat (5 + ($urandom % (fast ? 40 : 150))) @(posedge clk);

    // what the drain has to finish
    if ((reads_out != 0) && (aw_order.size() != 0)) drain_mix[0]++;
    else if (reads_out != 0) drain_mix[1]++;
    else if (aw_order.size() != 0) drain_mix[2]++;
    draining = 1'b1;
    if (use_alarm) alarm <= 1'b1;
    else clear <= 1'b1;
    @(posedge clk);
    ar_at = u_mem.ar_count + (arvalid ? 1 : 0);
    aw_at = u_mem.aw_count + (awvalid ? 1 : 0);
    clear <= 1'b0;

    // the data buffers are emptied by the edge that sees the alarm or the clear
    #1;
    if ((u_dma.u_rd.buf_count[0] != 0) || (u_dma.u_rd.buf_count[1] != 0) ||
        (u_dma.u_wr.buf_count[0] != 0) || (u_dma.u_wr.buf_count[1] != 0)) begin
      $error("buffers not emptied at once");
      errors++;
    end

    // the testbench drops what the interrupted commands would have produced or checked, and
    // during an alarm its producers keep offering words that the unit must refuse
    producer_flush = !use_alarm;
    cmd_queue.delete();
    done_expected.delete();
    read_expected[0].delete();
    read_expected[1].delete();
    write_source[0].delete();
    write_source[1].delete();

    repeat (300) @(posedge clk);
    if (u_mem.busy() || arvalid || awvalid || wvalid) begin
      $error("drain did not finish");
      errors++;
    end
    beat_expected.delete();
    draining = 1'b0;
    if ((u_mem.ar_count > ar_at) || (u_mem.aw_count > aw_at)) begin
      $error("requests issued during the drain");
      errors++;
    end
    if ((u_dma.u_rd.buf_count[0] != 0) || (u_dma.u_rd.buf_count[1] != 0) ||
        (u_dma.u_wr.buf_count[0] != 0) || (u_dma.u_wr.buf_count[1] != 0) ||
        !u_dma.u_rd.rd_req_idle_o || !u_dma.u_wr.wr_idle_o || busy) begin
      $error("buffers not cleared after the drain");
      errors++;
    end
    for (int unsigned i = 0; i < 64; i++) begin
      if ((u_dma.u_rd.g_capture[0].u_buf.u_data.g_banked.g_bank[0].u_macro.mem[i] !== '0) ||
          (u_dma.u_rd.g_capture[0].u_buf.u_data.g_banked.g_bank[1].u_macro.mem[i] !== '0) ||
          (u_dma.u_rd.g_capture[1].u_buf.u_data.g_banked.g_bank[0].u_macro.mem[i] !== '0) ||
          (u_dma.u_rd.g_capture[1].u_buf.u_data.g_banked.g_bank[1].u_macro.mem[i] !== '0)) begin
        ram_left++;
      end
    end
    if (ram_left != 0) begin
      $error("%0d read buffer ram words not zeroed by the drain", ram_left);
      errors++;
    end
    producer_flush = 1'b1;
    @(posedge clk);
    alarm <= 1'b0;
    @(posedge clk);
    producer_flush = 1'b0;

    // the interrupted write left an unknown mix, so the shadow takes the memory contents there
    for (int unsigned w = write_addr >> 3; w < (write_addr >> 3) + 256; w++) begin
      for (int b = 0; b < 8; b++) shadow[w*8+b] = u_mem.mem[w][8*b+:8];
    end
    check_memory(use_alarm ? "alarm" : "clear");

    // the unit works normally afterwards
    random_commands(20);
    wait_idle();
    check_memory(use_alarm ? "after alarm" : "after clear");
    $display("%s drain: %0d commands done", use_alarm ? "alarm" : "clear", commands_done);
  endtask

  // reset of the unit and the memory together in mid-traffic, then a command in the first cycle
  task automatic phase_reset();
    logic [31:0] write_addr;
    u_mem.stall_pct = 20;
    u_mem.b_delay_max = 6;
    rd_ready_pct = 80;
    wr_valid_pct = 100;
    write_addr = WriteRegion + 32'h8000;
    for (int unsigned round = 0; round < 6; round++) begin
      queue_cmd(1'b1, round[0], write_addr, 1024);
      queue_cmd(1'b0, 1'b0, ReadRegion + 32'h2000, 1024);
      queue_cmd(1'b0, 1'b1, ReadRegion + 32'h4000, 1024);
      repeat (5 + ($urandom % 200)) @(posedge clk);
      #1;
      rst_n = 1'b0;
      cmd_queue.delete();
      done_expected.delete();
      read_expected[0].delete();
      read_expected[1].delete();
      write_source[0].delete();
      write_source[1].delete();
      beat_expected.delete();
      repeat (3) @(posedge clk);

      // the shadow takes whatever the interrupted write left
      for (int unsigned w = write_addr >> 3; w < (write_addr >> 3) + 128; w++) begin
        for (int b = 0; b < 8; b++) shadow[w*8+b] = u_mem.mem[w][8*b+:8];
      end
      queue_cmd(1'b0, round[1], ReadRegion + 32'h0ff8, 24);
      queue_cmd(1'b1, round[0], WriteRegion + 32'h2ff0, 40);
      #1;
      rst_n = 1'b1;
      wait_idle();
      check_memory("reset");
    end
    $display("reset: %0d commands done", commands_done);
  endtask

  task automatic phase_enable();
    u_mem.stall_pct = 0;
    rd_ready_pct = 0;
    wr_valid_pct = 100;
    queue_cmd(1'b0, 1'b0, ReadRegion + 32'h2000, 64);
    queue_cmd(1'b0, 1'b1, ReadRegion + 32'h2100, 64);
    repeat (40) @(posedge clk);

    // the enable may drop only once every command is done, as the sequencer keeps it
    for (
        int unsigned i = 0;
        (i < 400) && ((cmd_queue.size() != 0) || cmd_valid || (done_expected.size() != 0));
        i++
    ) begin
      @(posedge clk);
    end

    // read words wait in the buffers while the unit is disabled
    en <= 1'b0;
    repeat (50) @(posedge clk);
    if (rd_strm[0].valid || rd_strm[1].valid || cmd_ready) begin
      $error("outputs active without enable");
      errors++;
    end
    en <= 1'b1;
    rd_ready_pct = 100;
    wait_idle();
    $display("enable: %0d commands done", commands_done);
  endtask

  // Raises the alarm with the read buffer rams holding words and the unit's gate shut, then checks
  // that a drain follows, zeroes the rams and issues no request, and that the unit works afterwards.
  // The drain start is counted in edges from the first one that sees both the alarm and the enable.
  task automatic alarm_shut_gate(input string name, input bit in_reset,
                                 input int unsigned enable_delay);
    int unsigned ram_used, ram_left, busy_cycles, ar_at, aw_at, edges, drain_edge;
    u_mem.stall_pct = 0;
    rd_ready_pct = 100;
    wr_valid_pct = 100;
    queue_cmd(1'b0, 1'b0, ReadRegion + 32'h2000, 512);
    queue_cmd(1'b0, 1'b1, ReadRegion + 32'h2400, 512);
    wait_idle();
    ram_used = read_ram_words();
    if (ram_used == 0) begin
      $error("%s: no read buffer ram word to zero", name);
      errors++;
    end

    ar_at = u_mem.ar_count;
    aw_at = u_mem.aw_count;
    #1;
    if (in_reset || (enable_delay != 0)) en = 1'b0;
    alarm = 1'b1;
    if (in_reset) begin
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      #1;
      rst_n = 1'b1;
    end
    repeat (enable_delay) @(posedge clk);
    #1;
    en = 1'b1;
    if (u_dma.gate_q) begin
      $error("%s: gate open when the alarm meets the enable", name);
      errors++;
    end

    busy_cycles = 0;
    drain_edge  = 0;
    for (edges = 1; edges <= 300; edges++) begin
      @(posedge clk);
      #1;
      if (busy) begin
        if (drain_edge == 0) drain_edge = edges;
        busy_cycles++;
      end
    end
    ram_left = read_ram_words();
    if (busy_cycles == 0) begin
      $error("%s: no drain", name);
      errors++;
    end
    if (busy) begin
      $error("%s: drain did not finish", name);
      errors++;
    end
    if (ram_left != 0) begin
      $error("%s: %0d of %0d read buffer ram words not zeroed", name, ram_left, ram_used);
      errors++;
    end
    if ((u_mem.ar_count != ar_at) || (u_mem.aw_count != aw_at)) begin
      $error("%s: requests issued under the alarm", name);
      errors++;
    end

    alarm <= 1'b0;
    repeat (2) @(posedge clk);
    random_commands(10);
    wait_idle();
    check_memory(name);
    $display("%s: drain from edge %0d for %0d cycles, %0d read buffer ram words, %0d commands done",
             name, drain_edge, busy_cycles, ram_used, commands_done);
  endtask

  // An alarm of one cycle that meets the gate shut has fallen by the first edge the gate passes, so
  // the unit does not take it. The sequencer clears the unit after an alarm, so no drain is checked
  // here, only that the unit stays quiet and works afterwards.
  task automatic alarm_pulse_shut_gate();
    int unsigned ar_at, aw_at;
    rd_ready_pct = 100;
    wr_valid_pct = 100;
    queue_cmd(1'b0, 1'b1, ReadRegion + 32'h2800, 64);
    wait_idle();
    ar_at = u_mem.ar_count;
    aw_at = u_mem.aw_count;
    if (u_dma.gate_q) begin
      $error("alarm pulse: gate open ahead of the alarm");
      errors++;
    end
    alarm <= 1'b1;
    @(posedge clk);
    alarm <= 1'b0;
    repeat (20) @(posedge clk);
    if ((u_mem.ar_count != ar_at) || (u_mem.aw_count != aw_at) || busy) begin
      $error("alarm pulse: unit not idle after the alarm");
      errors++;
    end
    random_commands(10);
    wait_idle();
    check_memory("alarm pulse");
    $display("alarm pulse: %0d commands done", commands_done);
  endtask

  // alarms raised in reset or between jobs, each meeting the gate shut
  task automatic phase_alarm_gate();
    alarm_shut_gate("alarm in reset, enable with the reset", 1'b1, 0);
    alarm_shut_gate("alarm in reset, enable 3 cycles later", 1'b1, 3);
    alarm_shut_gate("alarm between jobs", 1'b0, 0);
    alarm_shut_gate("alarm between jobs, enable 3 cycles later", 1'b0, 3);
    alarm_pulse_shut_gate();
  endtask

  task automatic check_cover();
    int unsigned missed;
    missed = 0;
    foreach (ar_lengths[i]) if ((ar_lengths[i] == 0) || (aw_lengths[i] == 0)) missed++;
    foreach (page_splits[i]) if (page_splits[i] == 0) missed++;
    foreach (id_changes[i]) if (id_changes[i] == 0) missed++;
    foreach (resp_codes[i]) if (resp_codes[i] == 0) missed++;
    foreach (drain_mix[i]) if (drain_mix[i] == 0) missed++;
    if ((key_beats == 0) || (key_partial == 0) || (key_splits == 0) || (key_drained == 0)) missed++;
    $display("cover: key beats %0d, %0d with partial strobes, %0d in drains, %0d key writes across a page",
             key_beats, key_partial, key_drained, key_splits);
    $display(
        "cover: page splits %0d/%0d, read ID changes %0d/%0d, SLVERR/DECERR on R %0d/%0d and on B %0d/%0d, drains with both/reads/writes %0d/%0d/%0d",
        page_splits[0], page_splits[1], id_changes[0], id_changes[1], resp_codes[0], resp_codes[1],
        resp_codes[2], resp_codes[3], drain_mix[0], drain_mix[1], drain_mix[2]);
    if (missed != 0) begin
      $error("%0d cover points not reached", missed);
      errors++;
    end
  endtask

  initial begin
    rd_ready_pct = 100;
    wr_valid_pct = 100;
    partial_pct = 25;
    partial_beats = 0;
    errors = 0;
    producer_flush = 1'b0;
    live = 1'b0;
    commands_done = 0;
    cycle = 0;
    r_first = -1;
    r_last = -1;
    w_first = -1;
    w_last = -1;
    r_beats = 0;
    w_beats = 0;
    empty_beats = 0;
    overtaken = 0;
    reads_out = 0;
    most_reads = 0;
    last_arid = 1'b0;
    foreach (ar_lengths[i]) ar_lengths[i] = 0;
    foreach (aw_lengths[i]) aw_lengths[i] = 0;
    foreach (page_splits[i]) page_splits[i] = 0;
    foreach (id_changes[i]) id_changes[i] = 0;
    foreach (resp_codes[i]) resp_codes[i] = 0;
    foreach (drain_mix[i]) drain_mix[i] = 0;
    key_beats = 0;
    key_partial = 0;
    key_splits = 0;
    key_drained = 0;
    draining = 1'b0;
    rst_n = 1'b0;
    en = 1'b0;
    clear = 1'b0;
    alarm = 1'b0;
    gate_next = 1'b0;
    window_setting = '0;
    fill_memory();
    u_mem.r_latency = ReadLatency;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    en <= 1'b1;
    set_window(1'b1, 32'h0000_0000, 32'h0002_0000);

    phase_zero_wait();
    phase_throughput(0);
    phase_throughput(ReadLatency);
    phase_backpressure();
    phase_key();
    phase_window();
    phase_bus_errors();
    phase_slow_consumer();
    phase_in_flight();
    phase_long_reads();
    phase_slow_memory();
    for (int i = 0; i < 24; i++) phase_drain(i[0], i[1], i % 3, i[2]);
    phase_reset();
    phase_enable();
    phase_alarm_gate();

    check_cover();
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    if (empty_beats == 0) $fatal(1, "FAIL: no drain finished a started write burst");
    if (partial_beats == 0) $fatal(1, "FAIL: no write beat carried a partial strobe");
    if (overtaken < 4)
      $fatal(1, "FAIL: only %0d write responses overtook one of the other ID", overtaken);
    $display(
        "PASS dpk_dma: %0d commands, reads %0d beats, writes %0d beats (%0d with partial strobes), %0d emptied in drains, %0d responses out of order, at most %0d sixteen-beat reads in flight",
        commands_done, u_mem.r_count, u_mem.w_count, partial_beats, empty_beats, overtaken,
        u_dma.u_axi_chk.long_reads_most);
    $finish;
  end

endmodule
