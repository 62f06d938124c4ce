module dpk_dma
  import dpk_pkg::*;
  import dpk_dma_pkg::*;
#(
    parameter int unsigned RdDepth = RdBufDepth
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        seq_dma_en_i,
    input  logic                        seq_dma_gate_next_i,
    input  logic                        seq_dma_clear_i,
    input  logic                        alarm_i,
    // command port
    input  logic                        cmd_valid_i,
    input  dpk_dma_cmd_t                cmd_i,
    output logic                        cmd_ready_o,
    output logic                        done_o,
    output logic                        busy_o,
    output logic         [         1:0] err_o,
    input  dpk_window_t                 window_i,
    // read buffers
    output dpk_strm_t                   dma_rd_strm0_o,
    output dpk_strm_t                   dma_rd_strm1_o,
    input  logic                        rd_ready0_i,
    input  logic                        rd_ready1_i,
    // write buffers
    input  dpk_strm_t                   wr_strm0_i,
    input  dpk_strm_t                   wr_strm1_i,
    output logic                        dma_wr_ready0_o,
    output logic                        dma_wr_ready1_o,
    // AXI4 manager
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic         [  AxiIdW-1:0] m_axi_awid_o,
    output logic         [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic         [         7:0] m_axi_awlen_o,
    output logic         [         2:0] m_axi_awsize_o,
    output logic         [         1:0] m_axi_awburst_o,
    output logic         [         3:0] m_axi_awcache_o,
    output logic         [         2:0] m_axi_awprot_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    output logic         [   WordW-1:0] m_axi_wdata_o,
    output logic         [   StrbW-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    input  logic         [  AxiIdW-1:0] m_axi_bid_i,
    input  logic         [         1:0] m_axi_bresp_i,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    output logic         [  AxiIdW-1:0] m_axi_arid_o,
    output logic         [AxiAddrW-1:0] m_axi_araddr_o,
    output logic         [         7:0] m_axi_arlen_o,
    output logic         [         2:0] m_axi_arsize_o,
    output logic         [         1:0] m_axi_arburst_o,
    output logic         [         3:0] m_axi_arcache_o,
    output logic         [         2:0] m_axi_arprot_o,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,
    input  logic         [  AxiIdW-1:0] m_axi_rid_i,
    input  logic         [   WordW-1:0] m_axi_rdata_i,
    input  logic         [         1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    output logic         [   StrbW-1:0] dma_host_key_strb_o,
    output logic                        dma_host_key_share_o
);

  localparam int unsigned TrackW = $bits(dpk_dma_track_t);
  localparam int unsigned TrackCountW = $clog2(CmdSlots + 1);

  logic en;

  // clock gate
  logic unit_clk, hold_d, gate_d, gate_q;
  logic req_busy, rd_busy, wr_busy;

  // drain control
  logic alarm_seen_q, drain_q;
  logic drain_start, stop, wipe, flush, idle, drain_en;

  // command tracker
  logic track_push, track_ready, track_valid, retire;
  dpk_dma_track_t track_entry, track_head;
  logic [TrackCountW-1:0] track_count;

  // unit links
  dpk_dma_burst_t req_rd_burst, req_wr_burst;
  logic req_rd_issue, req_wr_issue;
  logic [1:0][ RdCountW:0] rd_req_free;
  logic [1:0][BufCountW:0] wr_req_avail;
  logic rd_req_slot_ready, rd_req_idle, rd_req_share, rd_sweep;
  logic [1:0] wr_req_slot_ready;
  logic wr_idle;
  logic rd_done_valid, rd_done_err, done_rd_pop;
  logic [1:0] wr_done_valid, wr_done_err, done_wr_pop;

  // nothing is accepted in reset or in the first cycle after it
  logic live_q;

  always_ff @(posedge unit_clk or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else if (!live_q) live_q <= 1'b1;
  end

  // The gate stays open past the step while the unit holds work, so that words still in a read
  // buffer reach their sink or the drain. The hold term looks one cycle ahead only through the
  // command and write stream valids, so a new host command waits a cycle.
  assign hold_d = cmd_valid_i || wr_strm0_i.valid || wr_strm1_i.valid || track_valid || req_busy
      || rd_busy || wr_busy || drain_q || seq_dma_clear_i
      || (seq_dma_en_i && (alarm_i != alarm_seen_q));

  // One flop on the free clock drives the cell, so the enable never glitches. It loads the
  // sequencer's next gate value, so it opens in the same cycles as the sequencer's gate flops.
  assign gate_d = seq_dma_gate_next_i || hold_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gate_q <= 1'b0;
    else if (gate_d != gate_q) gate_q <= gate_d;
  end

  dpk_clk_gate u_gate (
      .clk_i(clk_i),
      .en_i (gate_q),
      .clk_o(unit_clk)
  );

  // nothing moves in a cycle whose edge the gate holds back
  assign en = seq_dma_en_i && live_q && gate_q;

  // an alarm or a clear stops new requests, finishes what the bus has started, then empties the unit
  // and zeroes the read buffer rams
  assign drain_start = seq_dma_clear_i || (alarm_i && !alarm_seen_q);
  assign stop = alarm_i || seq_dma_clear_i || drain_q;
  assign wipe = drain_start || drain_q;
  assign idle = rd_req_idle && wr_idle && !rd_sweep;
  assign flush = drain_q && idle;

  // a drain keeps the unit enabled until the bus is quiet
  assign busy_o = drain_q;
  assign drain_en = en && (drain_start || drain_q || (seq_dma_en_i && (alarm_i != alarm_seen_q)));

  always_ff @(posedge unit_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alarm_seen_q <= 1'b0;
      drain_q <= 1'b0;
    end else if (drain_en) begin
      alarm_seen_q <= alarm_i;
      drain_q <= drain_start || (drain_q && !idle);
    end
  end

  dpk_dma_req u_req (
      .clk_i              (unit_clk),
      .rst_ni             (rst_ni),
      .en_i               (en),
      .stop_i             (stop),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd_i),
      .cmd_ready_o        (cmd_ready_o),
      .window_i           (window_i),
      .req_track_push_o   (track_push),
      .req_track_entry_o  (track_entry),
      .track_req_ready_i  (track_ready),
      .req_busy_o         (req_busy),
      .rd_req_free_i      (rd_req_free),
      .rd_req_slot_ready_i(rd_req_slot_ready),
      .rd_req_idle_i      (rd_req_idle),
      .rd_req_share_i     (rd_req_share),
      .req_rd_issue_o     (req_rd_issue),
      .req_rd_burst_o     (req_rd_burst),
      .wr_req_avail_i     (wr_req_avail),
      .wr_req_slot_ready_i(wr_req_slot_ready),
      .req_wr_issue_o     (req_wr_issue),
      .req_wr_burst_o     (req_wr_burst),
      .m_axi_arvalid_o    (m_axi_arvalid_o),
      .m_axi_arready_i    (m_axi_arready_i),
      .m_axi_arid_o       (m_axi_arid_o),
      .m_axi_araddr_o     (m_axi_araddr_o),
      .m_axi_arlen_o      (m_axi_arlen_o),
      .m_axi_awvalid_o    (m_axi_awvalid_o),
      .m_axi_awready_i    (m_axi_awready_i),
      .m_axi_awid_o       (m_axi_awid_o),
      .m_axi_awaddr_o     (m_axi_awaddr_o),
      .m_axi_awlen_o      (m_axi_awlen_o)
  );

  dpk_dma_rd #(
      .BufDepth(RdDepth)
  ) u_rd (
      .clk_i              (unit_clk),
      .rst_ni             (rst_ni),
      .en_i               (en),
      .stop_i             (stop),
      .wipe_i             (wipe),
      .flush_i            (flush),
      .sweep_start_i      (drain_start),
      .req_rd_issue_i     (req_rd_issue),
      .req_burst_i        (req_rd_burst),
      .rd_req_free_o      (rd_req_free),
      .rd_req_slot_ready_o(rd_req_slot_ready),
      .rd_req_idle_o      (rd_req_idle),
      .rd_sweep_o         (rd_sweep),
      .rd_busy_o          (rd_busy),
      .rd_req_share_o     (rd_req_share),
      .m_axi_rvalid_i     (m_axi_rvalid_i),
      .m_axi_rready_o     (m_axi_rready_o),
      .m_axi_rid_i        (m_axi_rid_i),
      .m_axi_rdata_i      (m_axi_rdata_i),
      .m_axi_rresp_i      (m_axi_rresp_i),
      .m_axi_rlast_i      (m_axi_rlast_i),
      .dma_rd_strm0_o     (dma_rd_strm0_o),
      .dma_rd_strm1_o     (dma_rd_strm1_o),
      .rd_ready0_i        (rd_ready0_i),
      .rd_ready1_i        (rd_ready1_i),
      .rd_done_valid_o    (rd_done_valid),
      .rd_done_err_o      (rd_done_err),
      .done_rd_pop_i      (done_rd_pop)
  );

  dpk_dma_wr u_wr (
      .clk_i              (unit_clk),
      .rst_ni             (rst_ni),
      .en_i               (en),
      .stop_i             (stop),
      .wipe_i             (wipe),
      .flush_i            (flush),
      .req_wr_issue_i     (req_wr_issue),
      .req_burst_i        (req_wr_burst),
      .wr_req_avail_o     (wr_req_avail),
      .wr_req_slot_ready_o(wr_req_slot_ready),
      .wr_idle_o          (wr_idle),
      .wr_busy_o          (wr_busy),
      .wr_strm0_i         (wr_strm0_i),
      .wr_strm1_i         (wr_strm1_i),
      .dma_wr_ready0_o    (dma_wr_ready0_o),
      .dma_wr_ready1_o    (dma_wr_ready1_o),
      .m_axi_wvalid_o     (m_axi_wvalid_o),
      .m_axi_wready_i     (m_axi_wready_i),
      .m_axi_wdata_o      (m_axi_wdata_o),
      .m_axi_wstrb_o      (m_axi_wstrb_o),
      .m_axi_wlast_o      (m_axi_wlast_o),
      .m_axi_bvalid_i     (m_axi_bvalid_i),
      .m_axi_bready_o     (m_axi_bready_o),
      .m_axi_bid_i        (m_axi_bid_i),
      .m_axi_bresp_i      (m_axi_bresp_i),
      .wr_done_valid_o    (wr_done_valid),
      .wr_done_err_o      (wr_done_err),
      .done_wr_pop_i      (done_wr_pop),
      .wr_key_strb_o      (dma_host_key_strb_o),
      .wr_key_share_o     (dma_host_key_share_o)
  );

  // commands complete in the order they were accepted
  dpk_fifo #(
      .Depth(CmdSlots),
      .Width(TrackW)
  ) u_track (
      .clk_i      (unit_clk),
      .rst_ni     (rst_ni),
      .clear_i    (en && flush),
      .in_valid_i (track_push),
      .in_ready_o (track_ready),
      .in_data_i  (track_entry),
      .out_valid_o(track_valid),
      .out_ready_i(retire),
      .out_data_o (track_head),
      .count_o    (track_count)
  );

  always_comb begin
    retire = 1'b0;
    done_rd_pop = 1'b0;
    done_wr_pop = 2'b00;
    err_o = 2'b00;
    if (en && track_valid && !stop) begin
      if (track_head.window_err) begin
        retire = 1'b1;
        err_o  = 2'b10;
      end else if (track_head.empty) begin
        retire = 1'b1;
      end else if (!track_head.write) begin
        retire = rd_done_valid;
        done_rd_pop = rd_done_valid;
        err_o = {1'b0, rd_done_valid && rd_done_err};
      end else begin
        retire = wr_done_valid[track_head.share];
        done_wr_pop[track_head.share] = wr_done_valid[track_head.share];
        err_o = {1'b0, wr_done_valid[track_head.share] && wr_done_err[track_head.share]};
      end
    end
  end

  assign done_o = retire;

  // fixed attributes
  assign m_axi_arsize_o = AxSizeWord;
  assign m_axi_arburst_o = AxBurstIncr;
  assign m_axi_arcache_o = AxCacheModifiable;
  assign m_axi_arprot_o = AxProtData;
  assign m_axi_awsize_o = AxSizeWord;
  assign m_axi_awburst_o = AxBurstIncr;
  assign m_axi_awcache_o = AxCacheModifiable;
  assign m_axi_awprot_o = AxProtData;

  logic unused_count;
  assign unused_count = ^track_count;

endmodule
