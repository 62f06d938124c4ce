module dpk_dma_chk
  import dpk_pkg::*;
  import dpk_dma_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            seq_dma_en_i,
    input logic                            alarm_i,
    input logic                            stop,
    input logic                            cmd_ready_o,
    input logic                            done_o,
    input logic         [             1:0] err_o,
    input logic                            idle,
    input dpk_strm_t                       dma_rd_strm0_o,
    input dpk_strm_t                       dma_rd_strm1_o,
    input logic                            rd_ready0_i,
    input logic                            rd_ready1_i,
    input logic                            dma_wr_ready0_o,
    input logic                            dma_wr_ready1_o,
    input logic                            m_axi_arvalid_o,
    input logic                            m_axi_arready_i,
    input logic                            m_axi_awvalid_o,
    input logic                            m_axi_awready_i,
    input logic                            m_axi_wvalid_o,
    input logic                            m_axi_wready_i,
    input logic         [       WordW-1:0] m_axi_wdata_o,
    input logic         [       StrbW-1:0] m_axi_wstrb_o,
    input logic                            m_axi_rready_o,
    input logic                            m_axi_bready_o,
    // internal state
    input logic                            drain_q,
    input logic                            alarm_seen_q,
    input logic                            chk_valid_q,
    input dpk_dma_cmd_t                    chk_cmd_q,
    input logic         [             1:0] gen_valid_q,
    input logic         [BusWordAddrW-1:0] gen_word0_q,
    input logic         [BusWordAddrW-1:0] gen_word1_q,
    input logic         [   CmdWordsW-1:0] gen_left0_q,
    input logic         [   CmdWordsW-1:0] gen_left1_q,
    input logic         [    RdCountW-1:0] reserved_q,
    input logic                            rd_err_q,
    input logic         [             1:0] cap_valid_q,
    input logic         [   BufCountW-1:0] claimed0_q,
    input logic         [   BufCountW-1:0] claimed1_q,
    input logic         [             1:0] resp_err_q,
    input logic         [      BeatsW-1:0] w_beat_q,
    input logic                            w_gap_q,
    input logic         [    RdCountW-1:0] rd_count0,
    input logic         [    RdCountW-1:0] rd_count1,
    input logic         [             1:0] rd_sweep,
    input logic         [       WordW-1:0] rd_ram_data0,
    input logic         [       WordW-1:0] rd_ram_data1,
    input logic         [   BufCountW-1:0] wr_count0,
    input logic         [   BufCountW-1:0] wr_count1,

    // clock gate and read buffer storage
    input logic gate_open,
    input dpk_dma_word_t cap_word0,
    input dpk_dma_word_t cap_word1,
    input logic [WordW-1:0] rd_mem0[RdBufDepth],
    input logic [WordW-1:0] rd_mem1[RdBufDepth],
    input logic [WordW+$bits(dpk_dma_frame_t)-1:0] rd_out0[RdOutDepth],
    input logic [WordW+$bits(dpk_dma_frame_t)-1:0] rd_out1[RdOutDepth]
);

  logic [767:0] state;
  logic ar_waiting_q, aw_waiting_q, w_waiting_q, enable_q;
  logic ar_new, aw_new, w_new;

  assign state = 768'({
    drain_q,
    alarm_seen_q,
    chk_valid_q,
    chk_cmd_q,
    gen_valid_q,
    gen_word0_q,
    gen_word1_q,
    gen_left0_q,
    gen_left1_q,
    reserved_q,
    rd_err_q,
    cap_valid_q,
    claimed0_q,
    claimed1_q,
    resp_err_q,
    w_beat_q,
    w_gap_q,
    rd_count0,
    rd_count1,
    rd_sweep,
    rd_ram_data0,
    rd_ram_data1,
    wr_count0,
    wr_count1,
    m_axi_arvalid_o,
    m_axi_awvalid_o,
    m_axi_wvalid_o,
    m_axi_wdata_o,
    m_axi_wstrb_o
  });

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_waiting_q <= 1'b0;
      enable_q <= 1'b0;
      aw_waiting_q <= 1'b0;
      w_waiting_q <= 1'b0;
    end else begin
      ar_waiting_q <= m_axi_arvalid_o && !m_axi_arready_i;
      enable_q <= seq_dma_en_i;
      aw_waiting_q <= m_axi_awvalid_o && !m_axi_awready_i;
      w_waiting_q <= m_axi_wvalid_o && !m_axi_wready_i;
    end
  end

  assign ar_new = m_axi_arvalid_o && !ar_waiting_q;
  assign aw_new = m_axi_awvalid_o && !aw_waiting_q;
  assign w_new  = m_axi_wvalid_o && !w_waiting_q;

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // enable
  hold_without_enable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_dma_en_i |=> $stable(state));

  quiet_without_enable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_dma_en_i |->
      !cmd_ready_o && !done_o && !dma_rd_strm0_o.valid && !dma_rd_strm1_o.valid &&
      !dma_wr_ready0_o && !dma_wr_ready1_o && !m_axi_rready_o && !m_axi_bready_o);

  enable_kept_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_dma_en_i && enable_q |-> idle);

  err_with_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_o |-> err_o == 2'b00);

  // write data is zero whenever no beat is offered
  write_idle_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !m_axi_wvalid_o |-> (m_axi_wdata_o == '0) && (m_axi_wstrb_o == '0));

  // drain
  no_request_in_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop && seq_dma_en_i |=> !ar_new && !aw_new);

  empty_beats_in_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop && seq_dma_en_i |=> !w_new || ((m_axi_wdata_o == '0) && (m_axi_wstrb_o == '0)));

  no_done_in_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop |-> !done_o);

  no_stream_in_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop |-> !dma_wr_ready0_o && !dma_wr_ready1_o && !cmd_ready_o &&
      !dma_rd_strm0_o.valid && !dma_rd_strm1_o.valid);

  // the drain ends only after the read buffer rams and their read registers hold zero
  drain_end_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_q && seq_dma_en_i && idle |-> (rd_sweep == '0) && (rd_ram_data0 == '0) &&
      (rd_ram_data1 == '0));

  sweep_in_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_sweep != '0 |-> drain_q);

  alarm_drains_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alarm_i && !alarm_seen_q && seq_dma_en_i |=> drain_q);

  // clock gate
  buffer_gate_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_count0 != '0) || (rd_count1 != '0) || (wr_count0 != '0) || (wr_count1 != '0) |->
      gate_open);

  drain_gate_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_q || (rd_sweep != '0) |-> gate_open);

  quiet_without_clock_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gate_open |->
      !cmd_ready_o && !done_o && !dma_rd_strm0_o.valid && !dma_rd_strm1_o.valid &&
      !dma_wr_ready0_o && !dma_wr_ready1_o && !m_axi_rready_o && !m_axi_bready_o);

  /* verilator lint_on SYNCASYNCNET */

  // every word the read buffers held is zero when a drain ends, after a job and after an alarm
  int unsigned zero_checks;
  int unsigned zero_failures;
  int unsigned zero_left;

  always_comb begin
    zero_left = 0;
    for (int unsigned i = 0; i < RdBufDepth; i++) begin
      if ((rd_mem0[i] !== '0) || (rd_mem1[i] !== '0)) zero_left++;
    end
    for (int unsigned i = 0; i < RdOutDepth; i++) begin
      if ((rd_out0[i] !== '0) || (rd_out1[i] !== '0)) zero_left++;
    end
    if ((cap_word0 !== '0) || (cap_word1 !== '0)) zero_left++;
  end

  always @(posedge clk_i) begin
    if (rst_ni && drain_q && seq_dma_en_i && gate_open && idle) begin
      zero_checks <= zero_checks + 1;
      if (zero_left != 0) begin
        zero_failures <= zero_failures + 1;
        $error("dma: %0d read buffer words not zero at the end of a drain", zero_left);
      end
    end
  end

  initial zero_checks = 0;
  initial zero_failures = 0;

  final begin
    if (zero_checks != 0)
      $display("dma: read buffers zero at %0d drain ends, %0d failed", zero_checks, zero_failures);
  end

  // read streams, released while a drain empties the buffers or the unit is disabled
  dpk_handshake_chk #(
      .Width(1 + StrbW + WordW)
  ) u_rd0_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !stop && seq_dma_en_i),
      .valid_i(dma_rd_strm0_o.valid),
      .ready_i(rd_ready0_i),
      .data_i ({dma_rd_strm0_o.last, dma_rd_strm0_o.strb, dma_rd_strm0_o.data})
  );

  dpk_handshake_chk #(
      .Width(1 + StrbW + WordW)
  ) u_rd1_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && !stop && seq_dma_en_i),
      .valid_i(dma_rd_strm1_o.valid),
      .ready_i(rd_ready1_i),
      .data_i ({dma_rd_strm1_o.last, dma_rd_strm1_o.strb, dma_rd_strm1_o.data})
  );

endmodule

bind dpk_dma dpk_dma_chk u_dma_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .seq_dma_en_i   (seq_dma_en_i),
    .alarm_i        (alarm_i),
    .stop           (stop),
    .cmd_ready_o    (cmd_ready_o),
    .done_o         (done_o),
    .err_o          (err_o),
    .idle           (idle),
    .dma_rd_strm0_o (dma_rd_strm0_o),
    .dma_rd_strm1_o (dma_rd_strm1_o),
    .rd_ready0_i    (rd_ready0_i),
    .rd_ready1_i    (rd_ready1_i),
    .dma_wr_ready0_o(dma_wr_ready0_o),
    .dma_wr_ready1_o(dma_wr_ready1_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_rready_o (m_axi_rready_o),
    .m_axi_bready_o (m_axi_bready_o),
    .drain_q        (drain_q),
    .alarm_seen_q   (alarm_seen_q),
    .chk_valid_q    (u_req.chk_valid_q),
    .chk_cmd_q      (u_req.chk_cmd_q),
    .gen_valid_q    (u_req.gen_valid_q),
    .gen_word0_q    (u_req.gen_word_q[0]),
    .gen_word1_q    (u_req.gen_word_q[1]),
    .gen_left0_q    (u_req.gen_left_q[0]),
    .gen_left1_q    (u_req.gen_left_q[1]),
    .reserved_q     (u_rd.reserved_q),
    .rd_err_q       (u_rd.err_q),
    .cap_valid_q    (u_rd.cap_valid_q),
    .claimed0_q     (u_wr.claimed_q[0]),
    .claimed1_q     (u_wr.claimed_q[1]),
    .resp_err_q     (u_wr.resp_err_q),
    .w_beat_q       (u_wr.w_beat_q),
    .w_gap_q        (u_wr.w_gap_q),
    .rd_count0      (u_rd.buf_count[0]),
    .rd_count1      (u_rd.buf_count[1]),
    .rd_sweep       (u_rd.buf_sweep),
    .rd_ram_data0   (u_rd.g_capture[0].u_buf.data_rd_data),
    .rd_ram_data1   (u_rd.g_capture[1].u_buf.data_rd_data),
    .wr_count0      (u_wr.buf_count[0]),
    .wr_count1      (u_wr.buf_count[1]),
    .gate_open      (gate_open),
    .cap_word0      (u_rd.cap_word_q[0]),
    .cap_word1      (u_rd.cap_word_q[1]),
    .rd_mem0        ({u_rd.g_capture[0].u_buf.u_data.g_banked.g_bank[0].u_macro.mem,
                      u_rd.g_capture[0].u_buf.u_data.g_banked.g_bank[1].u_macro.mem}),
    .rd_mem1        ({u_rd.g_capture[1].u_buf.u_data.g_banked.g_bank[0].u_macro.mem,
                      u_rd.g_capture[1].u_buf.u_data.g_banked.g_bank[1].u_macro.mem}),
    .rd_out0        (u_rd.g_capture[0].u_buf.u_out.slot_q),
    .rd_out1        (u_rd.g_capture[1].u_buf.u_out.slot_q)
);

// read tracking and write bursts of the formal proof, as concurrent properties
module dpk_dma_order_chk
  import dpk_pkg::*;
  import dpk_dma_pkg::*;
#(
    parameter int unsigned RdDepth = RdBufDepth
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     wipe,
    input logic                     m_axi_arvalid_o,
    input logic                     m_axi_arready_i,
    input logic      [  AxiIdW-1:0] m_axi_arid_o,
    input logic                     m_axi_rvalid_i,
    input logic                     m_axi_rready_o,
    input logic      [  AxiIdW-1:0] m_axi_rid_i,
    input logic      [   WordW-1:0] m_axi_rdata_i,
    input logic                     m_axi_rlast_i,
    input logic                     m_axi_awvalid_o,
    input logic                     m_axi_awready_i,
    input logic      [  AxiIdW-1:0] m_axi_awid_o,
    input logic      [         7:0] m_axi_awlen_o,
    input logic                     m_axi_wvalid_o,
    input logic                     m_axi_wready_i,
    input logic                     m_axi_wlast_o,
    input logic                     m_axi_bvalid_i,
    input logic                     m_axi_bready_o,
    input logic      [  AxiIdW-1:0] m_axi_bid_i,
    input dpk_strm_t                dma_rd_strm0_o,
    input dpk_strm_t                dma_rd_strm1_o,
    input logic                     rd_ready0_i,
    input logic                     rd_ready1_i,
    input logic                     track_push,
    input logic                     track_ready,
    input logic                     track_valid,
    input logic      [         1:0] cap_load,
    input logic                     beat_keep,
    input logic      [         1:0] cap_valid_q,
    input logic      [RdCountW-1:0] buf_count0,
    input logic      [RdCountW-1:0] buf_count1,
    input logic      [RdCountW-1:0] buf_ram_count0,
    input logic      [RdCountW-1:0] buf_ram_count1,
    input logic                     rd_share_q,
    input logic      [RdCountW-1:0] reserved_q,
    input logic      [         1:0] resp_valid
);

  localparam int unsigned FlightW = 5;

  logic ar_take, r_beat, ar_waiting_q, ar_new, ar_id_q, ar_any_q, r_beat_q;
  logic [FlightW-1:0] reads_q;
  logic [1:0] rd_take, kept;
  logic [1:0][WordW-1:0] rd_data;
  logic [1:0][31:0] kept_q, taken_q;
  logic [WordW-1:0] words_q[2][$];
  logic [RdCountW-1:0] buf_count[2], buf_ram_count[2];
  logic [1:0] next_word_ok;

  // the next word of each stream against the oldest kept beat
  always_comb begin
    for (int d = 0; d < 2; d++) begin
      next_word_ok[d] = (words_q[d].size() != 0) && (rd_data[d] == words_q[d][0]);
    end
  end

  assign ar_take = m_axi_arvalid_o && m_axi_arready_i;
  assign r_beat = m_axi_rvalid_i && m_axi_rready_o;
  assign ar_new = m_axi_arvalid_o && !ar_waiting_q;
  assign rd_take = {dma_rd_strm1_o.valid && rd_ready1_i, dma_rd_strm0_o.valid && rd_ready0_i};
  assign rd_data = {dma_rd_strm1_o.data, dma_rd_strm0_o.data};
  assign kept = (beat_keep && !wipe) ? cap_load : 2'b00;
  assign buf_count = '{buf_count0, buf_count1};
  assign buf_ram_count = '{buf_ram_count0, buf_ram_count1};

  // reads in flight and the domain of the last read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
      ar_waiting_q <= 1'b0;
      ar_id_q <= 1'b0;
      ar_any_q <= 1'b0;
      r_beat_q <= 1'b0;
    end else begin
      reads_q <= reads_q + FlightW'(ar_take) - FlightW'(r_beat && m_axi_rlast_i);
      ar_waiting_q <= m_axi_arvalid_o && !m_axi_arready_i;
      if (ar_new) begin
        ar_id_q  <= m_axi_arid_o[0];
        ar_any_q <= 1'b1;
      end
      r_beat_q <= r_beat;
    end
  end

  // words kept from the bus and taken from the streams, in order, per domain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q  <= '0;
      taken_q <= '0;
      for (int d = 0; d < 2; d++) words_q[d].delete();
    end else if (wipe) begin
      kept_q  <= '0;
      taken_q <= '0;
      for (int d = 0; d < 2; d++) words_q[d].delete();
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (rd_take[d] && words_q[d].size() != 0) void'(words_q[d].pop_front());
        if (kept[d]) words_q[d].push_back(m_axi_rdata_i);
        kept_q[d]  <= kept_q[d] + 32'(kept[d]);
        taken_q[d] <= taken_q[d] + 32'(rd_take[d]);
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  reads_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reads_q + FlightW'(m_axi_arvalid_o) <= FlightW'(MaxReads));

  read_burst_tracked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (track_push |-> track_ready) and (r_beat |-> track_valid));

  read_domain_change_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_new && ar_any_q && m_axi_arid_o[0] != ar_id_q |-> reads_q == '0 && !r_beat_q);

  read_one_domain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_beat && m_axi_arvalid_o |-> m_axi_rid_i[0] == m_axi_arid_o[0]);

  for (genvar d = 0; d < 2; d++) begin : g_domain
    read_in_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || wipe) rd_take[d] |-> next_word_ok[d]);

    read_words_kept_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || wipe)
        kept_q[d] - taken_q[d] == 32'(cap_valid_q[d]) + 32'(buf_count[d]));

    read_slots_reserved_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(buf_ram_count[d]) + 32'(cap_valid_q[d])
        + ((rd_share_q == 1'(d)) ? 32'(reserved_q) : 32'd0) <= 32'(RdDepth));
  end

  /* verilator lint_on SYNCASYNCNET */

  // write bursts: beats of each offered AW in order, and one response per burst
  logic aw_waiting_q, aw_new, w_take, w_id, w_id_q, w_valid_q;
  logic [8:0] aw_queue_q[$];
  logic [7:0] w_beat_q;
  logic [8:0] w_head;
  logic aw_queued;

  assign aw_new = m_axi_awvalid_o && !aw_waiting_q;
  assign w_take = m_axi_wvalid_o && m_axi_wready_i;
  always_comb begin
    w_head = (aw_queue_q.size() != 0) ? aw_queue_q[0] : {m_axi_awid_o[0], m_axi_awlen_o};
    aw_queued = (aw_queue_q.size() != 0);
  end

  assign w_id = w_head[8];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_waiting_q <= 1'b0;
      w_beat_q <= '0;
      w_id_q <= 1'b0;
      w_valid_q <= 1'b0;
      aw_queue_q.delete();
    end else begin
      aw_waiting_q <= m_axi_awvalid_o && !m_axi_awready_i;
      if (aw_new) aw_queue_q.push_back({m_axi_awid_o[0], m_axi_awlen_o});
      if (w_take) begin
        w_beat_q <= m_axi_wlast_o ? '0 : w_beat_q + 1'b1;
        if (m_axi_wlast_o && aw_queue_q.size() != 0) void'(aw_queue_q.pop_front());
      end
      if (m_axi_wvalid_o) w_id_q <= w_id;
      w_valid_q <= m_axi_wvalid_o;
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  write_beats_with_aw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_take |-> (aw_queued || aw_new) && m_axi_wlast_o == (w_beat_q == w_head[7:0]));

  write_domain_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && w_valid_q |-> w_id == w_id_q);

  write_response_counted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_bvalid_i && m_axi_bready_o |-> resp_valid[m_axi_bid_i[0]]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_dma dpk_dma_order_chk #(
    .RdDepth(RdDepth)
) u_dma_order_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wipe           (wipe || flush),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_bid_i    (m_axi_bid_i),
    .dma_rd_strm0_o (dma_rd_strm0_o),
    .dma_rd_strm1_o (dma_rd_strm1_o),
    .rd_ready0_i    (rd_ready0_i),
    .rd_ready1_i    (rd_ready1_i),
    .track_push     (u_rd.track_push),
    .track_ready    (u_rd.track_ready),
    .track_valid    (u_rd.track_valid),
    .cap_load       ({u_rd.g_capture[1].cap_load, u_rd.g_capture[0].cap_load}),
    .beat_keep      (u_rd.beat_keep),
    .cap_valid_q    (u_rd.cap_valid_q),
    .buf_count0     (u_rd.buf_count[0]),
    .buf_count1     (u_rd.buf_count[1]),
    .buf_ram_count0 (u_rd.buf_ram_count[0]),
    .buf_ram_count1 (u_rd.buf_ram_count[1]),
    .rd_share_q     (u_rd.rd_share_q),
    .reserved_q     (u_rd.reserved_q),
    .resp_valid     (u_wr.resp_valid)
);
