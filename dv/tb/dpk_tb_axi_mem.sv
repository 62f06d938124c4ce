module dpk_tb_axi_mem
  import dpk_tb_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        awvalid_i,
  output logic        awready_o,
  input  logic [3:0]  awid_i,
  input  logic [31:0] awaddr_i,
  input  logic [7:0]  awlen_i,
  input  logic [2:0]  awsize_i,
  input  logic [1:0]  awburst_i,
  input  logic [3:0]  awcache_i,
  input  logic [2:0]  awprot_i,
  input  logic        wvalid_i,
  output logic        wready_o,
  input  logic [63:0] wdata_i,
  input  logic [7:0]  wstrb_i,
  input  logic        wlast_i,
  output logic        bvalid_o,
  input  logic        bready_i,
  output logic [3:0]  bid_o,
  output logic [1:0]  bresp_o,
  input  logic        arvalid_i,
  output logic        arready_o,
  input  logic [3:0]  arid_i,
  input  logic [31:0] araddr_i,
  input  logic [7:0]  arlen_i,
  input  logic [2:0]  arsize_i,
  input  logic [1:0]  arburst_i,
  input  logic [3:0]  arcache_i,
  input  logic [2:0]  arprot_i,
  output logic        rvalid_o,
  input  logic        rready_i,
  output logic [3:0]  rid_o,
  output logic [63:0] rdata_o,
  output logic [1:0]  rresp_o,
  output logic        rlast_o
);

  localparam int unsigned MaxReads = 8;
  localparam int unsigned MaxBeats = 16;

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned ready_at;
    logic [1:0] resp;
  } burst_t;

  dpk_tb_memory store = new;
  dpk_tb_mem_cfg cfg = new;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  int unsigned max_reads_seen = 0;

  typedef struct {
    logic [63:0] data;
    logic [7:0] strb;
    logic last;
    bit zero_before;
  } wbeat_t;

  localparam int unsigned MaxEarlyBeats = 64;

  wbeat_t wbeat_q[$];
  burst_t read_q[$];
  burst_t write_q[$];
  burst_t resp_q[$];
  int r_index;
  int b_index;
  longint unsigned read_end_cycle[2];
  bit wdata_zero_seen;
  int last_wdom;
  bit in_reset = 1'b0;

  // rewrite hooks: each word of [lo, hi) takes its new value right after its read beat number
  // need, so a later read of it sees the change
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned need[];
    int unsigned seen[];
    logic [63:0] words[];
  } hook_t;

  hook_t hooks[$];

  function automatic void hook_add(longint unsigned lo, int unsigned need[], logic [63:0] words[]);
    hook_t h;
    h.lo = lo;
    h.hi = lo + 8 * need.size();
    h.need = need;
    h.seen = new[need.size()];
    foreach (h.seen[i]) h.seen[i] = 0;
    h.words = words;
    hooks.push_back(h);
  endfunction

  function automatic void hook_beat(longint unsigned addr);
    foreach (hooks[h]) begin
      int unsigned index;
      if (addr < hooks[h].lo || addr >= hooks[h].hi) continue;
      index = (addr - hooks[h].lo) / 8;
      hooks[h].seen[index]++;
      if (hooks[h].seen[index] == hooks[h].need[index]) store.write64(addr, hooks[h].words[index]);
    end
  endfunction

  // previous cycle, for the stability checks
  logic aw_wait_q, w_wait_q, ar_wait_q;
  logic [46:0] aw_payload_q;
  logic [72:0] w_payload_q;
  logic [46:0] ar_payload_q;

  function automatic bit coin(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("axi memory: %s (cycle %0d)", what, cycle);
  endfunction

  function automatic bit strobe_run(logic [7:0] strb);
    int unsigned edges;
    edges = 0;
    for (int b = 0; b < 8; b++) if (strb[b] != (b == 0 ? 1'b0 : strb[b-1])) edges++;
    if (strb[7]) edges++;
    return edges <= 2;
  endfunction

  function automatic logic [1:0] resp_of(longint unsigned addr, int unsigned len);
    longint unsigned last;
    last = addr + 8 * (len + 1);
    if (cfg.err_hi > cfg.err_lo && addr < cfg.err_hi && last > cfg.err_lo) return cfg.err_resp;
    return RespOkay;
  endfunction

  function automatic void check_request(string channel, int unsigned id, longint unsigned addr,
                                        int unsigned len, logic [2:0] size, logic [1:0] burst,
                                        logic [3:0] cache, logic [2:0] prot);
    if (len + 1 > MaxBeats) fail($sformatf("%s burst of %0d beats", channel, len + 1));
    if ((addr % 4096) + 8 * (len + 1) > 4096)
      fail($sformatf("%s burst at 0x%08h crosses 4 KB", channel, addr));
    if (size != 3'd3) fail($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", channel, burst));
    if (cache != 4'b0010) fail($sformatf("%s cache 0x%0h", channel, cache));
    if (prot != 3'b000) fail($sformatf("%s prot %0d", channel, prot));
    if (id > 1) fail($sformatf("%s id %0d", channel, id));
    if (addr % 8 != 0) fail($sformatf("%s address 0x%08h unaligned", channel, addr));
  endfunction

  function automatic int pick(ref burst_t q[$]);
    int heads[$];
    bit seen[16];
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (q[i]) begin
      if (!seen[q[i].id]) begin
        seen[q[i].id] = 1'b1;
        if (q[i].ready_at <= cycle) heads.push_back(i);
      end
    end
    if (heads.size() == 0) return -1;
    if (!cfg.interleave) return heads[0];
    return heads[$urandom_range(heads.size()-1)];
  endfunction

  function automatic bit other_domain_reading(int unsigned id);
    foreach (read_q[i]) if (read_q[i].id != id) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (in_reset && (awvalid_i || wvalid_i || arvalid_i)) fail("request valid while in reset");
      in_reset = 1'b1;
      read_q.delete();
      write_q.delete();
      wbeat_q.delete();
      resp_q.delete();
      r_index = -1;
      b_index = -1;
      read_end_cycle = '{0, 0};
      wdata_zero_seen = 1'b1;
      last_wdom = -1;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
      ar_wait_q <= 1'b0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
    end else begin
      in_reset = 1'b0;
      cycle++;

      // handshake stability
      if (aw_wait_q && (!awvalid_i || aw_payload_q != {awid_i, awaddr_i, awlen_i, awsize_i}))
        fail("write address changed before ready");
      if (w_wait_q && (!wvalid_i || w_payload_q != {wdata_i, wstrb_i, wlast_i}))
        fail("write data changed before ready");
      if (ar_wait_q && (!arvalid_i || ar_payload_q != {arid_i, araddr_i, arlen_i, arsize_i}))
        fail("read address changed before ready");
      aw_wait_q <= awvalid_i && !awready_o;
      w_wait_q <= wvalid_i && !wready_o;
      ar_wait_q <= arvalid_i && !arready_o;
      aw_payload_q <= {awid_i, awaddr_i, awlen_i, awsize_i};
      w_payload_q <= {wdata_i, wstrb_i, wlast_i};
      ar_payload_q <= {arid_i, araddr_i, arlen_i, arsize_i};

      // share domains on the read channel
      if (arvalid_i && other_domain_reading(arid_i))
        fail($sformatf("read of domain %0d issued with the other domain outstanding", arid_i));
      if (arvalid_i && arid_i < 2 && read_end_cycle[1-arid_i] != 0
          && cycle < read_end_cycle[1-arid_i] + 2)
        fail("read of the other domain issued without an idle cycle after the last beat");

      // read address
      if (arvalid_i && arready_o) begin
        burst_t b;
        check_request("read", arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i);
        if (read_q.size() >= MaxReads) fail("more than 8 reads outstanding");
        b.id = arid_i;
        b.addr = araddr_i;
        b.len = arlen_i;
        b.beat = 0;
        b.ready_at = cycle + cfg.latency;
        b.resp = resp_of(araddr_i, arlen_i);
        read_q.push_back(b);
        if (read_q.size() > max_reads_seen) max_reads_seen = read_q.size();
        store.bursts.push_back('{cycle, 1'b0, arid_i, araddr_i, arlen_i + 1, b.resp});
      end

      // read data, never refused while the memory itself does not stall
      if (rvalid_o && !rready_i && cfg.rready_high) fail("read data refused by the manager");
      if (rvalid_o && rready_i) begin
        if (r_index < 0 || r_index >= read_q.size()) fail("read beat without a burst");
        else begin
          hook_beat(read_q[r_index].addr + 8 * read_q[r_index].beat);
          if (read_q[r_index].beat == read_q[r_index].len) begin
            if (read_q[r_index].id < 2) read_end_cycle[read_q[r_index].id] = cycle;
            read_q.delete(r_index);
          end else begin
            read_q[r_index].beat++;
          end
        end
        r_index = -1;
      end
      if (!(rvalid_o && !rready_i)) begin
        r_index = -1;
        rvalid_o <= 1'b0;
        rdata_o <= '0;
        rlast_o <= 1'b0;
        rresp_o <= '0;
        rid_o <= '0;
        if (coin(cfg.r_valid_pct)) begin
          r_index = pick(read_q);
          if (r_index >= 0) begin
            burst_t b;
            b = read_q[r_index];
            rvalid_o <= 1'b1;
            rid_o <= 4'(b.id);
            rdata_o <= (b.resp == RespOkay) ? store.read64(b.addr + 8 * b.beat) : '0;
            rresp_o <= b.resp;
            rlast_o <= (b.beat == b.len);
          end
        end
      end
      arready_o <= !cfg.ar_hold && coin(cfg.ar_ready_pct);

      // write address
      if (awvalid_i && awready_o) begin
        burst_t b;
        check_request("write", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i,
                      awprot_i);
        b.id = awid_i;
        b.addr = awaddr_i;
        b.len = awlen_i;
        b.beat = 0;
        b.ready_at = 0;
        b.resp = resp_of(awaddr_i, awlen_i);
        write_q.push_back(b);
        store.bursts.push_back('{cycle, 1'b1, awid_i, awaddr_i, awlen_i + 1, b.resp});
      end

      // write data, one zero cycle between the domains
      if (!wvalid_i && (wdata_i != '0 || wstrb_i != '0)) fail("write data nonzero with valid low");
      // a beat writes one field, so its strobes are a single run of bytes
      if (wvalid_i && !strobe_run(wstrb_i)) fail($sformatf("write strobe 0x%02h", wstrb_i));
      if (!wvalid_i && wdata_i == '0 && wstrb_i == '0) wdata_zero_seen = 1'b1;
      if (wvalid_i && wready_o) begin
        wbeat_q.push_back('{wdata_i, wstrb_i, wlast_i, wdata_zero_seen});
        wdata_zero_seen = 1'b0;
      end

      // beats meet their address in order, also when they came first
      while (wbeat_q.size() > 0 && write_q.size() > 0) begin
        burst_t b;
        wbeat_t w;
        longint unsigned addr;
        b = write_q[0];
        w = wbeat_q.pop_front();
        addr = b.addr + 8 * b.beat;
        if (last_wdom >= 0 && last_wdom != int'(b.id) && !w.zero_before)
          fail("write data of both domains without a zero cycle between them");
        last_wdom = b.id;
        if (w.last != (b.beat == b.len)) fail($sformatf("wlast wrong on beat %0d", b.beat));
        if (b.resp == RespOkay) store.write64(addr, w.data, w.strb);
        store.wbeats.push_back('{cycle, addr, w.data, w.strb, b.id});
        if (b.beat == b.len) begin
          b.ready_at = cycle + cfg.latency;
          resp_q.push_back(b);
          void'(write_q.pop_front());
        end else begin
          write_q[0].beat++;
        end
      end
      awready_o <= !cfg.aw_hold && coin(cfg.aw_ready_pct);
      wready_o <= (write_q.size() > 0 || cfg.early_w) && wbeat_q.size() < MaxEarlyBeats
          && coin(cfg.w_ready_pct);

      // write response
      if (bvalid_o && bready_i) begin
        if (b_index >= 0 && b_index < resp_q.size()) resp_q.delete(b_index);
        b_index = -1;
      end
      if (!(bvalid_o && !bready_i)) begin
        b_index = -1;
        bvalid_o <= 1'b0;
        bid_o <= '0;
        bresp_o <= '0;
        if (coin(cfg.b_valid_pct)) begin
          b_index = pick(resp_q);
          if (b_index >= 0) begin
            bvalid_o <= 1'b1;
            bid_o <= 4'(resp_q[b_index].id);
            bresp_o <= resp_q[b_index].resp;
          end
        end
      end
    end
  end

  function automatic int unsigned outstanding();
    return read_q.size() + write_q.size() + resp_q.size() + wbeat_q.size();
  endfunction

endmodule
