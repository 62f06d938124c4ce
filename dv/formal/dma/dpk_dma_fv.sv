module dpk_dma_fv
  import dpk_pkg::*;
  import dpk_dma_pkg::*;
#(
    parameter int unsigned RdDepth = 8,
    parameter int unsigned MaxWords = 8,
    parameter bit CheckFlight = 1'b1,
    parameter bit CheckRead = 1'b1,
    parameter bit CheckWrite = 1'b1,
    parameter bit CheckDrain = 1'b1
) (
    input logic               clk_i,
    input logic               gate_next_in,
    input logic               cmd_valid_in,
    input dpk_dma_cmd_t       cmd_in,
    input dpk_window_t        window_in,
    input logic         [1:0] rd_ready_in,
    input logic         [1:0] wr_valid_in,
    input logic               arready_in,
    input logic               awready_in,
    input logic               wready_in,
    input logic               rvalid_in,
    input logic         [1:0] rresp_in,
    input logic               bvalid_in,
    input logic               bid_in,
    input logic         [1:0] bresp_in,
    input logic               alarm_in,
    input logic               clear_in,
    input logic               watch_domain_in,
    input logic         [5:0] watch_beat_in,
    input logic               key_flip_in
);

  localparam int unsigned SeqW = 6;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = 3;
  localparam int unsigned FlightW = 5;
  localparam int unsigned QueueCountW = $clog2(MaxWrites + 1);
  localparam int unsigned AwQueueDepth = 16;
  localparam int unsigned AwPtrW = 4;
  localparam int unsigned RdAddrW = (RdDepth > 1) ? $clog2(RdDepth) : 1;

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  // write words carry no data, which the proof does not follow
  dpk_strm_t wr_strm0, wr_strm1;

  assign wr_strm0 = '{valid: wr_valid_in[0], last: 1'b0, strb: '1, data: '0};
  assign wr_strm1 = '{valid: wr_valid_in[1], last: 1'b0, strb: '1, data: '0};

  // the watched beat and the domain of the key commands, fixed for the whole run
  logic watch_domain_q, key_flip_q;
  logic [SeqW-1:0] watch_beat_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_domain_q <= watch_domain_in;
      watch_beat_q   <= watch_beat_in;
      key_flip_q     <= key_flip_in;
    end
  end

  // bus outputs
  logic cmd_ready, done, busy;
  logic [1:0] err;
  dpk_strm_t rd_strm0, rd_strm1;
  logic wr_ready0, wr_ready1;
  logic awvalid, wvalid, wlast, bready, arvalid, rready;
  logic [AxiIdW-1:0] awid, arid;
  logic [AxiAddrW-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst;
  logic [3:0] awcache, arcache;
  logic [WordW-1:0] wdata;
  logic [StrbW-1:0] wstrb, key_strb;
  logic key_share;

  // cycles in which the unit drops what it holds, and the first cycle after a drain
  logic wipe, drain_end_q;

  assign wipe = u_dut.en && u_dut.wipe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_end_q <= 1'b0;
    else drain_end_q <= u_dut.en && u_dut.flush;
  end

  // read memory model: bursts answered in order. One watched beat of one domain carries a one in bit
  // 0 and every other beat carries zero, so a beat lost, repeated or moved shows at the streams.
  logic [QueueDepth-1:0][8:0] ar_queue_q;
  logic [QueuePtrW-1:0] ar_head_q, ar_tail_q;
  logic [FlightW-1:0] reads_q;
  logic [7:0] r_beat_q;
  logic [1:0][SeqW-1:0] r_seq_q, out_seq_q;
  logic ar_take, r_offer, r_beat, r_last, r_id;
  logic [WordW-1:0] rdata;

  assign ar_take = arvalid && arready_in;
  assign r_id = ar_queue_q[ar_head_q][8];
  assign r_offer = rvalid_in && (reads_q != '0);
  assign r_beat = r_offer && rready;
  assign r_last = (r_beat_q == ar_queue_q[ar_head_q][7:0]);
  assign rdata = WordW'((r_id == watch_domain_q) && (r_seq_q[r_id] == watch_beat_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_head_q <= '0;
      ar_tail_q <= '0;
      reads_q   <= '0;
      r_beat_q  <= '0;
      r_seq_q   <= '0;
    end else begin
      if (ar_take) begin
        ar_queue_q[ar_tail_q] <= {arid[0], arlen};
        ar_tail_q <= ar_tail_q + 1'b1;
      end
      if (r_beat) begin
        r_seq_q[r_id] <= r_seq_q[r_id] + 1'b1;
        r_beat_q <= r_last ? '0 : r_beat_q + 1'b1;
        if (r_last) ar_head_q <= ar_head_q + 1'b1;
      end
      if (wipe) r_seq_q <= '0;
      reads_q <= reads_q + FlightW'(ar_take) - FlightW'(r_beat && r_last);
    end
  end

  // write memory model: a response per burst once its AW and its last W beat are both seen
  // The unit's queue holds eight bursts, and one more can wait on its last beat in the data
  // register, so the model keeps sixteen.
  logic [AwQueueDepth-1:0][8:0] aw_queue_q;
  logic [AwPtrW-1:0] aw_head_q, aw_tail_q;
  logic [FlightW-1:0] aw_count_q;
  logic [7:0] w_beat_q;
  logic aw_waiting_q, aw_new, w_take, w_id, w_prev_valid_q, w_prev_id_q;
  logic [1:0][FlightW-1:0] b_owed_q, b_due_q;
  logic b_offer, b_beat, aw_take;
  logic [FlightW-1:0] aw_open_q;

  assign aw_new = awvalid && !aw_waiting_q;
  assign w_take = wvalid && wready_in;
  assign w_id = (aw_count_q != '0) ? aw_queue_q[aw_head_q][8] : awid[0];
  assign aw_take = awvalid && awready_in;
  assign b_offer = bvalid_in && (b_due_q[bid_in] != '0);
  assign b_beat = b_offer && bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_head_q <= '0;
      aw_tail_q <= '0;
      aw_count_q <= '0;
      aw_waiting_q <= 1'b0;
      w_beat_q <= '0;
      w_prev_valid_q <= 1'b0;
      w_prev_id_q <= 1'b0;
      b_owed_q <= '0;
      b_due_q <= '0;
      aw_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + FlightW'(aw_take) - FlightW'(w_take && wlast);
      aw_waiting_q <= awvalid && !awready_in;
      if (aw_new) begin
        aw_queue_q[aw_tail_q] <= {awid[0], awlen};
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      aw_count_q <= aw_count_q + FlightW'(aw_new) - FlightW'(w_take && wlast);
      if (w_take) begin
        w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
        if (wlast) aw_head_q <= aw_head_q + 1'b1;
      end
      if (wvalid) w_prev_id_q <= w_id;
      w_prev_valid_q <= wvalid;
      for (int d = 0; d < 2; d++) begin
        b_owed_q[d] <= b_owed_q[d] + FlightW'(aw_new && awid[0] == 1'(d))
            - FlightW'(b_beat && bid_in == 1'(d));
        b_due_q[d] <= b_due_q[d] + FlightW'(w_take && wlast && w_id == 1'(d))
            - FlightW'(b_beat && bid_in == 1'(d));
      end
    end
  end

  // stimulus: the unit enabled throughout, alarm and clear at any time, no window check, and short
  // commands in the first two pages, which still cross a page boundary. The read order takes OKAY
  // responses only, because an error drops the rest of its command's words.
  always @(*) begin
    assume (cmd_in.bytes <= ByteLenW'(8 * MaxWords));
    assume (cmd_in.addr[AxiAddrW-1:13] == '0 && !window_in.check);
    if (CheckRead) assume (!rresp_in[1]);
    // the sequencer clears the unit only in a cycle whose edge the gate passes
    if (clear_in) assume (u_dut.gate_q);
    // write data is taken only for an address already taken, so a response follows both
    if (rst_ni && wready_in) assume (aw_open_q != '0 || aw_take);
    // the write proof marks the commands of one domain as key writes, so every beat's domain
    // tells whether it is a key beat
    if (CheckWrite) assume (cmd_in.key == (cmd_in.share ^ key_flip_q));
  end

  dpk_dma #(
      .RdDepth(RdDepth)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seq_dma_en_i       (1'b1),
      .seq_dma_gate_next_i(gate_next_in),
      .seq_dma_clear_i    (clear_in),
      .alarm_i            (alarm_in),
      .cmd_valid_i        (cmd_valid_in),
      .cmd_i              (cmd_in),
      .cmd_ready_o        (cmd_ready),
      .done_o             (done),
      .busy_o             (busy),
      .err_o              (err),
      .window_i           (window_in),
      .dma_rd_strm0_o     (rd_strm0),
      .dma_rd_strm1_o     (rd_strm1),
      .rd_ready0_i        (rd_ready_in[0]),
      .rd_ready1_i        (rd_ready_in[1]),
      .wr_strm0_i         (wr_strm0),
      .wr_strm1_i         (wr_strm1),
      .dma_wr_ready0_o    (wr_ready0),
      .dma_wr_ready1_o    (wr_ready1),
      .m_axi_awvalid_o    (awvalid),
      .m_axi_awready_i    (awready_in),
      .m_axi_awid_o       (awid),
      .m_axi_awaddr_o     (awaddr),
      .m_axi_awlen_o      (awlen),
      .m_axi_awsize_o     (awsize),
      .m_axi_awburst_o    (awburst),
      .m_axi_awcache_o    (awcache),
      .m_axi_awprot_o     (awprot),
      .m_axi_wvalid_o     (wvalid),
      .m_axi_wready_i     (wready_in),
      .m_axi_wdata_o      (wdata),
      .m_axi_wstrb_o      (wstrb),
      .m_axi_wlast_o      (wlast),
      .m_axi_bvalid_i     (b_offer),
      .m_axi_bready_o     (bready),
      .m_axi_bid_i        (AxiIdW'(bid_in)),
      .m_axi_bresp_i      (bresp_in),
      .m_axi_arvalid_o    (arvalid),
      .m_axi_arready_i    (arready_in),
      .m_axi_arid_o       (arid),
      .m_axi_araddr_o     (araddr),
      .m_axi_arlen_o      (arlen),
      .m_axi_arsize_o     (arsize),
      .m_axi_arburst_o    (arburst),
      .m_axi_arcache_o    (arcache),
      .m_axi_arprot_o     (arprot),
      .m_axi_rvalid_i     (r_offer),
      .m_axi_rready_o     (rready),
      .m_axi_rid_i        (AxiIdW'(r_id)),
      .m_axi_rdata_i      (rdata),
      .m_axi_rresp_i      (rresp_in),
      .m_axi_rlast_i      (r_last),
      .dma_host_key_strb_o (key_strb),
      .dma_host_key_share_o(key_share)
  );

  // read ids, and beats in the previous cycle
  logic ar_waiting_q, ar_new, ar_id_q, ar_any_q, r_beat_prev_q;

  assign ar_new = arvalid && !ar_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_waiting_q <= 1'b0;
      ar_id_q <= 1'b0;
      ar_any_q <= 1'b0;
      r_beat_prev_q <= 1'b0;
    end else begin
      ar_waiting_q <= arvalid && !arready_in;
      if (ar_new) begin
        ar_id_q  <= arid[0];
        ar_any_q <= 1'b1;
      end
      r_beat_prev_q <= r_beat;
    end
  end

  // words taken from the read streams
  logic [1:0] rd_take;
  logic [1:0][WordW-1:0] rd_data;

  assign rd_take = {rd_strm1.valid && rd_ready_in[1], rd_strm0.valid && rd_ready_in[0]};
  assign rd_data = {rd_strm1.data, rd_strm0.data};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_seq_q <= '0;
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (rd_take[d]) out_seq_q[d] <= out_seq_q[d] + 1'b1;
      end
      if (wipe) out_seq_q <= '0;
    end
  end

  // at most eight reads in flight, none lost by the burst tracker, and a change of domain only when
  // none is owed. The tracker holds the bursts the memory owes plus the one on the address channel,
  // which makes the rules inductive.
  always @(posedge clk_i) begin
    if (rst_ni && CheckFlight) begin
      assert (reads_q + FlightW'(arvalid) <= FlightW'(MaxReads));
      assert (!u_dut.u_rd.track_push || u_dut.u_rd.track_ready);
      assert (!r_beat || u_dut.u_rd.track_valid);
      assert (32'(u_dut.u_rd.track_count) == 32'(reads_q) + 32'(arvalid));
      assert (32'(u_dut.u_rd.u_track.count_q) <= MaxReads);

      // a read of the other domain waits for every beat of the current one and an idle cycle
      if (ar_new && ar_any_q && (arid[0] != ar_id_q)) begin
        assert (reads_q == '0);
        assert (!r_beat_prev_q);
      end
      if (reads_q != '0) assert (arid[0] == r_id || !arvalid);

      // every read owed or offered is of the domain of the last issue
      if (arvalid) assert (arid[0] == u_dut.u_rd.rd_share_q);
      if (ar_any_q && !ar_new) assert (ar_id_q == u_dut.u_rd.rd_share_q);
      if (!ar_any_q) assert (!ar_waiting_q && reads_q == '0);
      for (int i = 0; i < int'(MaxReads); i++) begin
        if (FlightW'(i) < reads_q)
          assert (ar_queue_q[3'(ar_head_q+3'(i))][8] == u_dut.u_rd.rd_share_q);
      end
      assert (3'(ar_tail_q - ar_head_q) == 3'(reads_q));
    end
  end

  // read tracking
  always @(posedge clk_i) begin
    if (rst_ni && CheckRead) begin
      for (int d = 0; d < 2; d++) begin
        // each word leaves once, in the order its beat arrived
        if (rd_take[d]) begin
          assert (rd_data[d][0] == ((1'(d) == watch_domain_q) && (out_seq_q[d] == watch_beat_q)));
        end

        // every beat sits in exactly one place between the bus and the stream
        assert (r_seq_q[d] - out_seq_q[d] == SeqW'(u_dut.u_rd.cap_valid_q[d])
                + SeqW'(u_dut.u_rd.buf_count[d]));

        // space is reserved before the beats arrive, so no slot is written twice
        assert (RdCountW'(u_dut.u_rd.buf_ram_count[d]) + RdCountW'(u_dut.u_rd.cap_valid_q[d])
                + ((u_dut.u_rd.rd_share_q == 1'(d)) ? u_dut.u_rd.reserved_q : '0)
                <= RdCountW'(RdDepth));
      end
    end
  end

  // The read order's induction: the burst tracker matches the model's owed bursts, the reservation
  // counts their beats still to come, and every word held between the bus and a stream carries the
  // watched bit exactly at its place in the order.
  logic [RdCountW-1:0] beats_owed;

  always @(*) begin
    beats_owed = '0;
    for (int i = 0; i < int'(MaxReads); i++) begin
      if (FlightW'(i) < FlightW'(u_dut.u_rd.track_count))
        beats_owed = beats_owed + RdCountW'(burst_entry(
          u_dut.u_rd.u_track.slot_q[3'(u_dut.u_rd.u_track.read_ptr_q+3'(i))]
        )) + RdCountW'(1);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && CheckRead && CheckFlight) begin
      assert (3'(u_dut.u_rd.u_track.write_ptr_q - u_dut.u_rd.u_track.read_ptr_q)
              == 3'(u_dut.u_rd.track_count));
      for (int i = 0; i < int'(MaxReads); i++) begin
        if (FlightW'(i) < reads_q)
          assert (ar_queue_q[3'(ar_head_q+3'(i))] == burst_entry(
              u_dut.u_rd.u_track.slot_q[3'(u_dut.u_rd.u_track.read_ptr_q+3'(i))]
          ));
        if (FlightW'(i) < FlightW'(u_dut.u_rd.track_count))
          assert (burst_entry(
              u_dut.u_rd.u_track.slot_q[3'(u_dut.u_rd.u_track.read_ptr_q+3'(i))]
          ) [7:0] < 8'(MaxBeats));
      end
      if (arvalid)
        assert ({arid[0], arlen} == burst_entry(
            u_dut.u_rd.u_track.slot_q[3'(u_dut.u_rd.u_track.write_ptr_q-3'd1)]
        ));
      if (reads_q != '0)
        assert (r_beat_q <= ar_queue_q[ar_head_q][7:0]);
        else assert (r_beat_q == '0);
      assert (u_dut.u_rd.reserved_q == beats_owed - RdCountW'(r_beat_q));
      if (u_dut.u_req.gen_valid_q[0]) assert (u_dut.u_req.gen_left_q[0] != '0);
      assert (!u_dut.u_rd.err_q);

      // after a drain under the alarm the unit stays empty until the alarm falls
      if (u_dut.alarm_seen_q && !u_dut.drain_q) begin
        assert (u_dut.u_rd.track_count == '0 && !u_dut.u_req.chk_valid_q);
        assert (u_dut.u_req.gen_valid_q == '0 && u_dut.u_rd.cap_valid_q == '0);
        assert (u_dut.u_rd.buf_count[0] == '0 && u_dut.u_rd.buf_count[1] == '0);
      end
    end
  end

  for (genvar d = 0; d < 2; d++) begin : g_order
    logic [SeqW-1:0] place;

    always @(posedge clk_i) begin
      if (rst_ni && CheckRead && CheckFlight) begin
        assert (RdAddrW'(u_dut.u_rd.g_capture[d].u_buf.wr_ptr_q - u_dut.u_rd.g_capture[d].u_buf.rd_ptr_q)
                == RdAddrW'(u_dut.u_rd.g_capture[d].u_buf.ram_count_q));
        assert (u_dut.u_rd.g_capture[d].u_buf.ram_count_q <= RdCountW'(RdDepth));
        assert (2'(u_dut.u_rd.g_capture[d].u_buf.u_out.write_ptr_q
                - u_dut.u_rd.g_capture[d].u_buf.u_out.read_ptr_q)
                == 2'(u_dut.u_rd.g_capture[d].u_buf.u_out.count_q));
        assert (32'(u_dut.u_rd.g_capture[d].u_buf.u_out.count_q)
                + 32'(u_dut.u_rd.g_capture[d].u_buf.pending_q) <= RdOutDepth);
        if (u_dut.u_rd.g_capture[d].u_buf.sweep_q)
          assert (u_dut.u_rd.g_capture[d].u_buf.ram_count_q == '0
                  && !u_dut.u_rd.g_capture[d].u_buf.pending_q);

        for (int k = 0; k < int'(RdOutDepth); k++) begin
          if (k < int'(u_dut.u_rd.g_capture[d].u_buf.u_out.count_q))
            assert (u_dut.u_rd.g_capture[d].u_buf.u_out.slot_q[2'(
                    u_dut.u_rd.g_capture[d].u_buf.u_out.read_ptr_q + 2'(k))][0]
                    == watched(
                1'(d), out_seq_q[d] + SeqW'(k)
            ));
        end
        place = out_seq_q[d] + SeqW'(u_dut.u_rd.g_capture[d].u_buf.u_out.count_q);
        if (u_dut.u_rd.g_capture[d].u_buf.pending_q)
          assert (u_dut.u_rd.g_capture[d].u_buf.u_data.g_flops.rd_data_q[0] == watched(
              1'(d), place
          ));
        place = place + SeqW'(u_dut.u_rd.g_capture[d].u_buf.pending_q);
        for (int k = 0; k < int'(RdDepth); k++) begin
          if (k < int'(u_dut.u_rd.g_capture[d].u_buf.ram_count_q))
            assert (u_dut.u_rd.g_capture[d].u_buf.u_data.g_flops.mem_q[RdAddrW'(
                    u_dut.u_rd.g_capture[d].u_buf.rd_ptr_q + RdAddrW'(k))][0]
                    == watched(
                1'(d), place + SeqW'(k)
            ));
        end
        place = place + SeqW'(u_dut.u_rd.g_capture[d].u_buf.ram_count_q);
        if (u_dut.u_rd.cap_valid_q[d])
          assert (u_dut.u_rd.cap_word_q[d].data[0] == watched(1'(d), place));
      end
    end
  end

  // write tracking
  always @(posedge clk_i) begin
    if (rst_ni && CheckWrite) begin
      // every W beat belongs to an offered AW and the burst ends on its last beat
      if (w_take) begin
        assert (aw_count_q != '0 || aw_new);
        if (aw_count_q != '0) begin
          assert (wlast == (w_beat_q == aw_queue_q[aw_head_q][7:0]));
        end else begin
          assert (wlast == (w_beat_q == awlen));
        end
      end

      // an idle bus cycle between the beats of the two domains
      if (wvalid && w_prev_valid_q) assert (w_id == w_prev_id_q);
      if (!wvalid) assert (wdata == '0 && wstrb == '0);

      // each response is taken once, by the tracker of its domain
      for (int d = 0; d < 2; d++) begin
        assert (u_dut.u_wr.resp_count[d] == QueueCountW'(b_owed_q[d])
                + QueueCountW'(aw_new && awid[0] == 1'(d)));
        assert (b_due_q[d] <= b_owed_q[d] && b_owed_q[d] <= FlightW'(MaxWrites));
        assert (u_dut.u_wr.resp_count[d] <= QueueCountW'(MaxWrites));
      end
      assert (aw_open_q + FlightW'(awvalid && !aw_new) == aw_count_q && aw_open_q <= aw_count_q);
      assert (aw_count_q <= FlightW'(MaxWrites + 1));
      assert (AwPtrW'(aw_tail_q - aw_head_q) == AwPtrW'(aw_count_q));
      assert (b_owed_q[0] - b_due_q[0] + b_owed_q[1] - b_due_q[1] == aw_count_q);
      assert (b_owed_q[1] - b_due_q[1] == aw_count_ids(aw_queue_q, aw_head_q, aw_count_q));

      // The model's bursts are those in the unit's queue, after the one whose last beat waits in
      // the data register. The beat counts agree, which makes the rules inductive.
      assert ((u_dut.u_wr.queue_count + QueueCountW'(wvalid && wlast))
              == QueueCountW'(aw_count_q) + QueueCountW'(aw_new));
      assert (u_dut.u_wr.queue_count <= QueueCountW'(MaxWrites));
      assert (3'(u_dut.u_wr.u_queue.write_ptr_q - u_dut.u_wr.u_queue.read_ptr_q)
              == 3'(u_dut.u_wr.queue_count));
      if (aw_waiting_q) assert (awvalid);
      if (u_dut.u_req.gen_valid_q[1]) assert (u_dut.u_req.gen_left_q[1] != '0);
      for (int i = 0; i < int'(MaxWrites); i++) begin
        if (FlightW'(i) < FlightW'(u_dut.u_wr.queue_count)) begin
          assert (burst_entry(u_dut.u_wr.u_queue.slot_q[3'(u_dut.u_wr.u_queue.read_ptr_q+3'(i))]) [
                  7:0] < 8'(MaxBeats));
        end
        if (FlightW'(i) + FlightW'(aw_new) < FlightW'(u_dut.u_wr.queue_count)) begin
          assert (aw_queue_q[AwPtrW'(aw_head_q+AwPtrW'(wvalid&&wlast)+AwPtrW'(i))] ==
                  burst_entry(u_dut.u_wr.u_queue.slot_q[3'(u_dut.u_wr.u_queue.read_ptr_q+3'(i))]));
        end
      end
      if (aw_new) begin
        assert (u_dut.u_wr.queue_count != '0);
        assert ({awid[0], awlen} == burst_entry(
            u_dut.u_wr.u_queue.slot_q[3'(u_dut.u_wr.u_queue.write_ptr_q-3'd1)]
        ));
      end
      if (wvalid) begin
        assert (!u_dut.u_wr.w_gap_q && u_dut.u_wr.w_share_q == w_id);
        if (wlast) begin
          assert (u_dut.u_wr.w_beat_q == '0 && w_beat_q == aw_queue_q[aw_head_q][7:0]);
        end else begin
          assert (8'(u_dut.u_wr.w_beat_q) == w_beat_q + 8'd1);
          assert (w_beat_q < aw_queue_q[aw_head_q][7:0]);
        end
        assert (aw_count_q != '0);
      end else begin
        assert (u_dut.u_wr.w_gap_q);
        assert (8'(u_dut.u_wr.w_beat_q) == w_beat_q);
        if (aw_count_q != '0)
          assert (w_beat_q <= aw_queue_q[aw_head_q][7:0]);
          else if (aw_new)
            assert (w_beat_q <= awlen);
            else assert (w_beat_q == '0);
      end
      if (w_prev_valid_q && wvalid) assert (w_prev_id_q == u_dut.u_wr.w_share_q);

      // key strobes are the strobes of a key beat the bus takes, and nothing else
      assert (key_strb == ((w_take && (w_id ^ key_flip_q)) ? wstrb : '0));
      if (key_strb != '0) assert (key_share == w_id);
      if (wvalid) assert (u_dut.u_wr.w_key_q == (u_dut.u_wr.w_share_q ^ key_flip_q));
      if (u_dut.u_req.chk_valid_q)
        assert (u_dut.u_req.chk_cmd_q.key == (u_dut.u_req.chk_cmd_q.share ^ key_flip_q));
      if (u_dut.u_req.gen_valid_q[1])
        assert (u_dut.u_req.gen_key_q[1] == (u_dut.u_req.gen_share_q[1] ^ key_flip_q));
      for (int i = 0; i < int'(MaxWrites); i++) begin
        if (FlightW'(i) < FlightW'(u_dut.u_wr.queue_count)) begin
          assert (key_marked(u_dut.u_wr.u_queue.slot_q[3'(u_dut.u_wr.u_queue.read_ptr_q+3'(i))]));
        end
      end
    end
  end

  // a queued burst carries the key mark of its domain
  function automatic logic key_marked(input dpk_dma_burst_t burst);
    return burst.key == (burst.share ^ key_flip_q);
  endfunction

  // a burst of the unit's trackers and queue as the models hold it
  function automatic logic [8:0] burst_entry(input dpk_dma_burst_t burst);
    return {burst.share, 8'(burst.beats - 1'b1)};
  endfunction

  // the watched bit of a beat at a place in the order of its domain
  function automatic logic watched(input logic domain, input logic [SeqW-1:0] seq);
    return (domain == watch_domain_q) && (seq == watch_beat_q);
  endfunction

  // bursts of domain 1 among those the write model holds
  function automatic logic [FlightW-1:0] aw_count_ids(input logic [AwQueueDepth-1:0][8:0] queue,
                                                      input logic [AwPtrW-1:0] head,
                                                      input logic [FlightW-1:0] count);
    logic [FlightW-1:0] ones;
    ones = '0;
    for (int i = 0; i < int'(AwQueueDepth); i++) begin
      if (FlightW'(i) < count) ones = ones + FlightW'(queue[AwPtrW'(head+AwPtrW'(i))][8]);
    end
    return ones;
  endfunction

  // Alarm and clear drains. The bus gets every beat and response it is owed, then the unit holds
  // nothing and its read buffers hold zero. The invariants in a drain make the rules inductive.
  always @(posedge clk_i) begin
    if (rst_ni && CheckDrain) begin
      if (drain_end_q) begin
        assert (reads_q == '0 && !arvalid);
        assert (aw_count_q == '0 && aw_open_q == '0 && !awvalid && !wvalid);
        assert (b_owed_q == '0 && b_due_q == '0);
        assert (u_dut.u_rd.reserved_q == '0 && u_dut.u_rd.track_count == '0);
        assert (u_dut.u_wr.queue_count == '0);
      end

      if (u_dut.drain_q) assert (u_dut.gate_q && u_dut.live_q);
      if (aw_waiting_q) assert (awvalid);
      assert (aw_open_q + FlightW'(awvalid && !aw_new) == aw_count_q);
      assert (aw_open_q <= aw_count_q);
      assert (u_dut.u_wr.queue_count <= QueueCountW'(MaxWrites));
      assert (u_dut.u_wr.resp_count[0] <= QueueCountW'(MaxWrites));
      assert (u_dut.u_wr.resp_count[1] <= QueueCountW'(MaxWrites));
      assert (aw_count_q <= FlightW'(MaxWrites + 1));
      assert (AwPtrW'(aw_tail_q - aw_head_q) == AwPtrW'(aw_count_q));
      assert (b_owed_q[0] - b_due_q[0] + b_owed_q[1] - b_due_q[1] == aw_count_q);
      assert (b_owed_q[1] - b_due_q[1] == aw_count_ids(aw_queue_q, aw_head_q, aw_count_q));
      assert ((u_dut.u_wr.queue_count + QueueCountW'(wvalid && wlast))
              == QueueCountW'(aw_count_q) + QueueCountW'(aw_new));
      if (!wvalid) assert (u_dut.u_wr.w_data_q[0] == '0 && u_dut.u_wr.w_data_q[1] == '0);
      for (int d = 0; d < 2; d++) begin
        assert (u_dut.u_wr.resp_count[d] == QueueCountW'(b_owed_q[d])
                + QueueCountW'(aw_new && awid[0] == 1'(d)));
        assert (b_due_q[d] <= b_owed_q[d] && b_owed_q[d] <= FlightW'(MaxWrites));
        if (!u_dut.u_rd.cap_valid_q[d]) assert (u_dut.u_rd.cap_word_q[d] == '0);
      end

      if (drain_end_q || u_dut.drain_q) begin
        assert (u_dut.u_rd.cap_valid_q == '0);
        assert (u_dut.u_rd.buf_count[0] == '0 && u_dut.u_rd.buf_count[1] == '0);
        assert (u_dut.u_wr.buf_count[0] == '0 && u_dut.u_wr.buf_count[1] == '0);
        assert (u_dut.u_wr.claimed_q[0] == '0 && u_dut.u_wr.claimed_q[1] == '0);
        for (int i = 0; i < int'(RdOutDepth); i++) begin
          assert (u_dut.u_rd.g_capture[0].u_buf.u_out.slot_q[i] == '0);
          assert (u_dut.u_rd.g_capture[1].u_buf.u_out.slot_q[i] == '0);
        end
        for (int i = 0; i < int'(WrBufDepth); i++) begin
          assert (u_dut.u_wr.g_buffer[0].u_buf.slot_q[i] == '0);
          assert (u_dut.u_wr.g_buffer[1].u_buf.slot_q[i] == '0);
        end
      end
    end
  end

  // Alarm drain start. The gate model passes every edge, so the unit leaves reset at its first edge
  // even with the gate shut, and the later drain start after reset is seen in simulation only.
  logic gate_passed_q, alarm_open_q, alarm_drain_q, alarm_shut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_passed_q <= 1'b0;
      alarm_open_q  <= 1'b0;
      alarm_drain_q <= 1'b0;
      alarm_shut_q  <= 1'b0;
    end else begin
      if (u_dut.gate_q) gate_passed_q <= 1'b1;
      alarm_open_q  <= alarm_in && !u_dut.alarm_seen_q;
      alarm_drain_q <= alarm_in && !u_dut.alarm_seen_q && u_dut.gate_q && gate_passed_q;
      alarm_shut_q  <= alarm_in && !u_dut.alarm_seen_q && !u_dut.gate_q;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && CheckDrain) begin
      if (alarm_open_q) assert (u_dut.gate_q);
      if (alarm_drain_q) assert (u_dut.drain_q);
      if (gate_passed_q) assert (u_dut.live_q);
    end
  end

  // read buffer rams: a sweep zeroes the words below its pointer, and a drain past its sweep, or
  // its end, finds every word and the read register at zero
  for (genvar d = 0; d < 2; d++) begin : g_sweep
    always @(posedge clk_i) begin
      if (rst_ni && CheckDrain) begin
        if (u_dut.u_rd.g_capture[d].u_buf.sweep_q) begin
          assert (u_dut.drain_q);
          for (int i = 0; i < int'(RdDepth); i++) begin
            if (i < int'(u_dut.u_rd.g_capture[d].u_buf.sweep_ptr_q))
              assert (u_dut.u_rd.g_capture[d].u_buf.u_data.g_flops.mem_q[i] == '0);
          end
        end else if (u_dut.drain_q || drain_end_q) begin
          assert (u_dut.u_rd.g_capture[d].u_buf.u_data.g_flops.rd_data_q == '0);
          for (int i = 0; i < int'(RdDepth); i++) begin
            assert (u_dut.u_rd.g_capture[d].u_buf.u_data.g_flops.mem_q[i] == '0);
          end
        end
      end
    end
  end

  // a drain that met read beats and write bursts owed on the bus
  logic drain_reads_q, drain_writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_reads_q  <= 1'b0;
      drain_writes_q <= 1'b0;
    end else if (drain_end_q) begin
      drain_reads_q  <= 1'b0;
      drain_writes_q <= 1'b0;
    end else if (wipe) begin
      if (r_beat) drain_reads_q <= 1'b1;
      if (w_take) drain_writes_q <= 1'b1;
    end
  end

  // the interesting cases are reached
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (drain_end_q && drain_reads_q && drain_writes_q);
      cover (drain_end_q && alarm_in && drain_reads_q);
      cover (alarm_shut_q && alarm_in && !u_dut.alarm_seen_q && u_dut.gate_q && gate_passed_q);
      if (RdDepth >= MaxReads) cover (reads_q == FlightW'(MaxReads));
      cover (ar_new && ar_any_q && (arid[0] != ar_id_q));
      cover (rd_take[1] && rd_data[1][0] && watch_beat_q == SeqW'(RdDepth));
      cover (u_dut.u_rd.rd_req_free_o[0] == '0);
      cover (b_beat && bid_in && b_owed_q[0] != '0);
      cover (w_take && wlast && w_id && w_beat_q != '0);
      cover (aw_count_q == FlightW'(MaxWrites + 1));
      if (CheckWrite) cover ((key_strb != '0) && (key_strb != '1) && wlast);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{cmd_ready, done, busy, err, wr_ready0, wr_ready1, awaddr, araddr, awsize,
                            arsize, awprot, arprot, awburst, arburst, awcache, arcache, awid, arid,
                            rd_strm0, rd_strm1};

endmodule
