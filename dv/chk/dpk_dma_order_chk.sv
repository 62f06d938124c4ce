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
