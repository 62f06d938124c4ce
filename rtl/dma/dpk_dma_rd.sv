module dpk_dma_rd
  import dpk_pkg::*;
  import dpk_dma_pkg::*;
#(
    parameter int unsigned BufDepth = RdBufDepth
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    en_i,
    input  logic                                    stop_i,
    input  logic                                    wipe_i,
    input  logic                                    flush_i,
    input  logic                                    sweep_start_i,
    // burst issue
    input  logic                                    req_rd_issue_i,
    input  dpk_dma_burst_t                          req_burst_i,
    output logic           [       1:0][RdCountW:0] rd_req_free_o,
    output logic                                    rd_req_slot_ready_o,
    output logic                                    rd_req_idle_o,
    output logic                                    rd_sweep_o,
    output logic                                    rd_busy_o,
    output logic                                    rd_req_share_o,
    // read data channel
    input  logic                                    m_axi_rvalid_i,
    output logic                                    m_axi_rready_o,
    input  logic           [AxiIdW-1:0]             m_axi_rid_i,
    input  logic           [ WordW-1:0]             m_axi_rdata_i,
    input  logic           [       1:0]             m_axi_rresp_i,
    input  logic                                    m_axi_rlast_i,
    // read buffers
    output dpk_strm_t                               dma_rd_strm0_o,
    output dpk_strm_t                               dma_rd_strm1_o,
    input  logic                                    rd_ready0_i,
    input  logic                                    rd_ready1_i,
    // command completion
    output logic                                    rd_done_valid_o,
    output logic                                    rd_done_err_o,
    input  logic                                    done_rd_pop_i
);

  localparam int unsigned BurstW = $bits(dpk_dma_burst_t);
  localparam int unsigned TrackCountW = $clog2(MaxReads + 1);
  localparam int unsigned DoneCountW = $clog2(CmdSlots + 1);

  // burst tracker, one entry per outstanding burst
  logic track_push, track_pop, track_ready, track_valid;
  dpk_dma_burst_t track_head;
  logic [TrackCountW-1:0] track_count;

  // beat decode
  logic beat, beat_err, beat_share, beat_cmd_end, beat_keep;

  // reservation and error state
  logic rd_share_q;
  logic [RdCountW-1:0] reserved_q;
  logic err_q;
  logic state_en;

  // capture stage
  logic [1:0] cap_valid_q;
  dpk_dma_word_t cap_word_q[2];
  logic end_valid_q, end_err_q;
  logic end_en;

  // read buffers
  logic [1:0] buf_out_valid, buf_sweep;
  dpk_dma_word_t buf_out[2];
  logic [RdCountW-1:0] buf_count[2], buf_ram_count[2];
  logic [1:0] strm_ready;

  logic done_ready;
  logic unused_done_count;
  logic [DoneCountW-1:0] done_count;

  assign track_push = en_i && req_rd_issue_i;
  assign track_pop  = beat && m_axi_rlast_i && track_valid;

  dpk_fifo #(
      .Depth(MaxReads),
      .Width(BurstW)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (en_i && flush_i),
      .in_valid_i (track_push),
      .in_ready_o (track_ready),
      .in_data_i  (req_burst_i),
      .out_valid_o(track_valid),
      .out_ready_i(track_pop),
      .out_data_o (track_head),
      .count_o    (track_count)
  );

  assign rd_req_slot_ready_o = track_ready;
  assign rd_req_idle_o = !track_valid;
  assign rd_sweep_o = |buf_sweep;
  assign rd_req_share_o = rd_share_q;

  // beats are always accepted because every burst has its buffer space reserved
  assign m_axi_rready_o = en_i;
  assign beat = m_axi_rvalid_i && en_i;
  assign beat_err = m_axi_rresp_i[1];
  assign beat_share = m_axi_rid_i[0];
  assign beat_cmd_end = m_axi_rlast_i && track_head.cmd_end;
  assign beat_keep = !stop_i && !err_q && !beat_err;

  assign state_en = en_i && (track_push || beat || flush_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_share_q <= 1'b0;
      reserved_q <= '0;
      err_q <= 1'b0;
    end else if (state_en) begin
      if (flush_i) begin
        reserved_q <= '0;
        err_q <= 1'b0;
      end else begin
        if (track_push) rd_share_q <= req_burst_i.share;
        reserved_q <= reserved_q + (track_push ? RdCountW'(req_burst_i.beats) : '0) -
            RdCountW'(beat);
        if (beat) err_q <= !beat_cmd_end && (err_q || beat_err);
      end
    end
  end

  // capture registers, split by RID before any flop
  for (genvar d = 0; d < 2; d++) begin : g_capture
    logic cap_load, cap_en;
    assign cap_load = beat && (beat_share == 1'(d));
    assign cap_en   = en_i && (cap_load || cap_valid_q[d] || wipe_i || flush_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cap_valid_q[d] <= 1'b0;
        cap_word_q[d]  <= '0;
      end else if (cap_en) begin
        cap_valid_q[d] <= cap_load && beat_keep && !wipe_i;
        if (cap_load && beat_keep && !wipe_i) begin
          cap_word_q[d] <= '{
              last: beat_cmd_end,
              strb: beat_cmd_end ? track_head.last_strb : {StrbW{1'b1}},
              data: m_axi_rdata_i
          };
        end else begin
          cap_word_q[d] <= '0;
        end
      end
    end

    dpk_dma_rdbuf #(
        .Depth(BufDepth)
    ) u_buf (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .en_i         (en_i),
        .wipe_i       (wipe_i || flush_i),
        .sweep_start_i(sweep_start_i),
        .in_valid_i   (cap_valid_q[d]),
        .in_word_i    (cap_word_q[d]),
        .out_valid_o  (buf_out_valid[d]),
        .out_ready_i  (strm_ready[d] && !stop_i),
        .out_word_o   (buf_out[d]),
        .ram_count_o  (buf_ram_count[d]),
        .count_o      (buf_count[d]),
        .sweep_o      (buf_sweep[d])
    );

    // ram space left after the words already on their way to it
    assign rd_req_free_o[d] = (RdCountW + 1)'(BufDepth) - (RdCountW + 1)'(buf_ram_count[d]) -
        (RdCountW + 1)'(cap_valid_q[d]) -
        ((rd_share_q == 1'(d)) ? (RdCountW + 1)'(reserved_q) : '0);
  end

  assign strm_ready = {rd_ready1_i, rd_ready0_i};

  assign dma_rd_strm0_o = '{
          valid: buf_out_valid[0] && en_i && !stop_i,
          last: buf_out[0].last,
          strb: buf_out[0].strb,
          data: buf_out[0].data
      };
  assign dma_rd_strm1_o = '{
          valid: buf_out_valid[1] && en_i && !stop_i,
          last: buf_out[1].last,
          strb: buf_out[1].strb,
          data: buf_out[1].data
      };

  // end of command, one cycle behind the last beat so the word is in its buffer first
  assign end_en = en_i && (beat || end_valid_q || flush_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
      end_err_q   <= 1'b0;
    end else if (end_en) begin
      end_valid_q <= beat && beat_cmd_end && track_valid && !stop_i && !flush_i;
      end_err_q   <= err_q || beat_err;
    end
  end

  dpk_fifo #(
      .Depth(CmdSlots),
      .Width(1)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (en_i && flush_i),
      .in_valid_i (en_i && end_valid_q),
      .in_ready_o (done_ready),
      .in_data_i  (end_err_q),
      .out_valid_o(rd_done_valid_o),
      .out_ready_i(en_i && done_rd_pop_i),
      .out_data_o (rd_done_err_o),
      .count_o    (done_count)
  );

  // bursts outstanding, words on their way to or in a buffer, a sweep or a completion not yet taken
  assign rd_busy_o = track_valid || (cap_valid_q != '0) || end_valid_q || rd_done_valid_o
      || (buf_count[0] != '0) || (buf_count[1] != '0) || rd_sweep_o;

  // the tracker bounds outstanding commands, so these counts are not needed
  assign unused_done_count = ^{done_ready, done_count, track_count};

  // only the domain bit of the ID and the error bit of the response matter here
  logic unused_beat_bits;
  assign unused_beat_bits = ^{m_axi_rid_i[AxiIdW-1:1], m_axi_rresp_i[0], track_head.share,
                              track_head.beats, track_head.key};

endmodule
