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
    input logic                            m_axi_wlast_o,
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
    input logic [WordW+$bits(dpk_dma_frame_t)-1:0] rd_out1[RdOutDepth],

    // write buffer storage and the write data registers
    input logic [WordW+StrbW-1:0] wr_mem0[WrBufDepth],
    input logic [WordW+StrbW-1:0] wr_mem1[WrBufDepth],
    input logic [      WordW-1:0] w_data0_q,
    input logic [      WordW-1:0] w_data1_q,

    // key strobes, and the write bursts as the data channel takes them in
    input logic [StrbW-1:0] dma_host_key_strb_o,
    input logic             dma_host_key_share_o,
    input logic             wr_issue,
    input logic             wr_issue_key,
    input logic             wr_issue_share,
    input logic             wr_flush
);

  logic [767:0] state;
  logic ar_waiting_q, aw_waiting_q, w_waiting_q, enable_q;
  logic ar_new, aw_new, w_new;
  logic gate_passed_q, alarm_pending;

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
      gate_passed_q <= 1'b0;
    end else begin
      ar_waiting_q <= m_axi_arvalid_o && !m_axi_arready_i;
      enable_q <= seq_dma_en_i;
      aw_waiting_q <= m_axi_awvalid_o && !m_axi_awready_i;
      w_waiting_q <= m_axi_wvalid_o && !m_axi_wready_i;
      if (gate_open) gate_passed_q <= 1'b1;
    end
  end

  assign ar_new = m_axi_arvalid_o && !ar_waiting_q;
  assign aw_new = m_axi_awvalid_o && !aw_waiting_q;
  assign w_new  = m_axi_wvalid_o && !w_waiting_q;
  assign alarm_pending = alarm_i && !alarm_seen_q && seq_dma_en_i;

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

  // after a drain under the alarm nothing is taken in until the alarm falls
  alarm_held_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alarm_seen_q && !drain_q |-> !chk_valid_q && (gen_valid_q == '0) && (cap_valid_q == '0) &&
      (rd_count0 == '0) && (rd_count1 == '0));

  sweep_in_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_sweep != '0 |-> drain_q);

  // An alarm the unit has not taken opens the gate for the next edge, and the drain starts at the
  // first edge the gate passes. The first edge after reset only brings the unit out of reset, so
  // there the drain starts one edge later.
  alarm_gate_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alarm_pending |=> gate_open);

  alarm_drains_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alarm_pending && gate_open && gate_passed_q |=> drain_q);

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

  // key strobes
  logic [1:0] burst_q[$];
  logic w_take, beat_key, beat_share;

  assign w_take = m_axi_wvalid_o && m_axi_wready_i;

  always_comb begin
    beat_key = 1'b0;
    beat_share = 1'b0;
    if (burst_q.size() != 0) {beat_key, beat_share} = burst_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q.delete();
    end else if (wr_flush) begin
      burst_q.delete();
    end else begin
      if (w_take && m_axi_wlast_o && (burst_q.size() != 0)) void'(burst_q.pop_front());
      if (wr_issue) burst_q.push_back({wr_issue_key, wr_issue_share});
    end
  end

  key_strb_taken_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_host_key_strb_o == ((w_take && beat_key) ? m_axi_wstrb_o : '0));

  key_share_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_host_key_strb_o != '0 |-> dma_host_key_share_o == beat_share);

  key_quiet_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> dma_host_key_strb_o == '0);

  /* verilator lint_on SYNCASYNCNET */

  // every word the read and write buffers held is zero when a drain ends, after a job, after the
  // clear that follows a decapsulation's key writes and after an alarm
  int unsigned zero_checks;
  int unsigned zero_failures;
  int unsigned zero_left;
  int unsigned wr_zero_left;

  always_comb begin
    zero_left = 0;
    for (int unsigned i = 0; i < RdBufDepth; i++) begin
      if ((rd_mem0[i] !== '0) || (rd_mem1[i] !== '0)) zero_left++;
    end
    for (int unsigned i = 0; i < RdOutDepth; i++) begin
      if ((rd_out0[i] !== '0) || (rd_out1[i] !== '0)) zero_left++;
    end
    if ((cap_word0 !== '0) || (cap_word1 !== '0)) zero_left++;
    wr_zero_left = 0;
    for (int unsigned i = 0; i < WrBufDepth; i++) begin
      if ((wr_mem0[i] !== '0) || (wr_mem1[i] !== '0)) wr_zero_left++;
    end
    if ((w_data0_q !== '0) || (w_data1_q !== '0)) wr_zero_left++;
  end

  always @(posedge clk_i) begin
    if (rst_ni && drain_q && seq_dma_en_i && gate_open && idle) begin
      zero_checks <= zero_checks + 1;
      if (zero_left != 0 || wr_zero_left != 0) begin
        zero_failures <= zero_failures + 1;
        $error("dma: %0d read buffer words and %0d write buffer words not zero at the end of a drain",
               zero_left, wr_zero_left);
      end
    end
  end

  initial zero_checks = 0;
  initial zero_failures = 0;

  final begin
    if (zero_checks != 0)
      $display("dma: read and write buffers zero at %0d drain ends, %0d failed", zero_checks,
               zero_failures);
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
    .m_axi_wlast_o  (m_axi_wlast_o),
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
    .gate_open      (gate_q),
    .cap_word0      (u_rd.cap_word_q[0]),
    .cap_word1      (u_rd.cap_word_q[1]),
    .rd_mem0        ({u_rd.g_capture[0].u_buf.u_data.g_banked.g_bank[0].u_macro.mem,
                      u_rd.g_capture[0].u_buf.u_data.g_banked.g_bank[1].u_macro.mem}),
    .rd_mem1        ({u_rd.g_capture[1].u_buf.u_data.g_banked.g_bank[0].u_macro.mem,
                      u_rd.g_capture[1].u_buf.u_data.g_banked.g_bank[1].u_macro.mem}),
    .rd_out0        (u_rd.g_capture[0].u_buf.u_out.slot_q),
    .rd_out1        (u_rd.g_capture[1].u_buf.u_out.slot_q),
    .wr_mem0        (u_wr.g_buffer[0].u_buf.slot_q),
    .wr_mem1        (u_wr.g_buffer[1].u_buf.slot_q),
    .w_data0_q      (u_wr.w_data_q[0]),
    .w_data1_q      (u_wr.w_data_q[1]),
    .dma_host_key_strb_o (dma_host_key_strb_o),
    .dma_host_key_share_o(dma_host_key_share_o),
    .wr_issue            (u_wr.queue_push),
    .wr_issue_key        (u_wr.req_burst_i.key),
    .wr_issue_share      (u_wr.req_burst_i.share),
    .wr_flush            (en && flush)
);

// burst tracking of the formal proof over every burst in flight
module dpk_dma_flight_chk
  import dpk_pkg::*;
  import dpk_dma_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                m_axi_arvalid_o,
    input logic                m_axi_arready_i,
    input logic                ar_id,
    input logic                m_axi_rvalid_i,
    input logic                m_axi_rready_o,
    input logic                m_axi_rlast_i,
    input logic                m_axi_awvalid_o,
    input logic                m_axi_awready_i,
    input logic                aw_id,
    input logic                m_axi_wvalid_o,
    input logic                m_axi_wready_i,
    input logic                m_axi_wlast_o,
    input logic                m_axi_bvalid_i,
    input logic                m_axi_bready_o,
    input logic                b_id,
    input logic [         3:0] track_count,
    input logic                rd_share_q,
    input logic [         3:0] resp_count0,
    input logic [         3:0] resp_count1,
    input logic [         3:0] queue_count,
    input logic [RdCountW-1:0] reserved_q,
    input logic                drain_flush
);

  logic ar_take, ar_new, r_end, aw_new, w_end, b_beat, w_id;
  logic ar_waiting_q, aw_waiting_q, ar_id_q, ar_any_q;
  logic ar_ids_q[$];
  logic aw_ids_q[$];
  int reads_q, writes_open_q;
  int owed_q[2], due_q[2];
  logic [3:0] resp_count[2];
  logic [1:0] owed_ok, due_ok;
  logic reads_one_domain;
  logic drain_end_q;

  assign ar_take = m_axi_arvalid_o && m_axi_arready_i;
  assign ar_new = m_axi_arvalid_o && !ar_waiting_q;
  assign r_end = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;
  assign aw_new = m_axi_awvalid_o && !aw_waiting_q;
  assign w_end = m_axi_wvalid_o && m_axi_wready_i && m_axi_wlast_o;
  assign b_beat = m_axi_bvalid_i && m_axi_bready_o;
  assign resp_count = '{resp_count0, resp_count1};

  // domain of the burst whose data goes out now
  always_comb begin
    w_id = (aw_ids_q.size() != 0) ? aw_ids_q[0] : aw_id;
    reads_one_domain = 1'b1;
    foreach (ar_ids_q[i]) begin
      if (ar_ids_q[i] != rd_share_q) reads_one_domain = 1'b0;
    end
  end

  // read bursts the memory owes, oldest first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_waiting_q <= 1'b0;
      ar_id_q <= 1'b0;
      ar_any_q <= 1'b0;
      reads_q <= 0;
      ar_ids_q.delete();
    end else begin
      ar_waiting_q <= m_axi_arvalid_o && !m_axi_arready_i;
      if (ar_new) begin
        ar_id_q  <= ar_id;
        ar_any_q <= 1'b1;
      end
      reads_q <= reads_q + int'(ar_take) - int'(r_end);
      if (r_end && ar_ids_q.size() != 0) void'(ar_ids_q.pop_front());
      if (ar_take) ar_ids_q.push_back(ar_id);
    end
  end

  // write bursts without their last beat, and responses owed and due per domain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_waiting_q <= 1'b0;
      writes_open_q <= 0;
      owed_q <= '{0, 0};
      due_q <= '{0, 0};
      aw_ids_q.delete();
    end else begin
      aw_waiting_q <= m_axi_awvalid_o && !m_axi_awready_i;
      writes_open_q <= writes_open_q + int'(aw_new) - int'(w_end);
      for (int d = 0; d < 2; d++) begin
        owed_q[d] <= owed_q[d] + int'(aw_new && aw_id == 1'(d))
            - int'(b_beat && b_id == 1'(d));
        due_q[d] <= due_q[d] + int'(w_end && w_id == 1'(d))
            - int'(b_beat && b_id == 1'(d));
      end
      if (w_end && aw_ids_q.size() != 0) void'(aw_ids_q.pop_front());
      if (aw_new) aw_ids_q.push_back(aw_id);
    end
  end

  // first cycle after a drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_end_q <= 1'b0;
    else drain_end_q <= drain_flush;
  end

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      owed_ok[d] = int'(resp_count[d]) == owed_q[d] + int'(aw_new && aw_id == 1'(d));
      due_ok[d]  = due_q[d] <= owed_q[d];
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  read_tracker_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(track_count) == reads_q + int'(m_axi_arvalid_o) && track_count <= 4'(MaxReads));

  read_issue_domain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!m_axi_arvalid_o || ar_id == rd_share_q)
      && (!ar_any_q || ar_new || ar_id_q == rd_share_q));

  read_owed_domain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reads_one_domain && (reads_q == 0 || !m_axi_arvalid_o || ar_id == ar_ids_q[0]));

  // the queue's bursts and one whose last beat waits in the data register
  write_bursts_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_open_q <= int'(MaxWrites) + 1);

  write_responses_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_ok == 2'b11 && due_ok == 2'b11);

  // the queue holds every offered burst whose last beat has not left the data register
  write_queue_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(queue_count) + int'(m_axi_wvalid_o && m_axi_wlast_o) == writes_open_q + int'(aw_new));

  // a drain ends with every beat and response the bus owed taken and nothing left in the unit
  drain_end_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_end_q |-> reads_q == 0 && !m_axi_arvalid_o && writes_open_q == 0 && !m_axi_awvalid_o
      && !m_axi_wvalid_o && owed_q[0] == 0 && owed_q[1] == 0 && due_q[0] == 0 && due_q[1] == 0
      && track_count == '0 && queue_count == '0 && reserved_q == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_dma dpk_dma_flight_chk u_dma_flight_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .ar_id          (m_axi_arid_o[0]),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .aw_id          (m_axi_awid_o[0]),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .b_id           (m_axi_bid_i[0]),
    .track_count    (4'(u_rd.track_count)),
    .rd_share_q     (u_rd.rd_share_q),
    .resp_count0    (4'(u_wr.resp_count[0])),
    .resp_count1    (4'(u_wr.resp_count[1])),
    .queue_count    (4'(u_wr.queue_count)),
    .reserved_q     (u_rd.reserved_q),
    .drain_flush    (en && flush)
);
