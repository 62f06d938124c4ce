module dpk_dma_wr
  import dpk_pkg::*;
  import dpk_dma_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     en_i,
    input  logic                                     stop_i,
    input  logic                                     wipe_i,
    input  logic                                     flush_i,
    // burst issue
    input  logic                                     req_wr_issue_i,
    input  dpk_dma_burst_t                           req_burst_i,
    output logic           [       1:0][BufCountW:0] wr_req_avail_o,
    output logic           [       1:0]              wr_req_slot_ready_o,
    output logic                                     wr_idle_o,
    output logic                                     wr_busy_o,
    // write buffers
    input  dpk_strm_t                                wr_strm0_i,
    input  dpk_strm_t                                wr_strm1_i,
    output logic                                     dma_wr_ready0_o,
    output logic                                     dma_wr_ready1_o,
    // write data channel
    output logic                                     m_axi_wvalid_o,
    input  logic                                     m_axi_wready_i,
    output logic           [ WordW-1:0]              m_axi_wdata_o,
    output logic           [ StrbW-1:0]              m_axi_wstrb_o,
    output logic                                     m_axi_wlast_o,
    // write response channel
    input  logic                                     m_axi_bvalid_i,
    output logic                                     m_axi_bready_o,
    input  logic           [AxiIdW-1:0]              m_axi_bid_i,
    input  logic           [       1:0]              m_axi_bresp_i,
    // command completion per share domain
    output logic           [       1:0]              wr_done_valid_o,
    output logic           [       1:0]              wr_done_err_o,
    input  logic           [       1:0]              done_wr_pop_i,
    // strobes of each key beat that the bus takes
    output logic           [ StrbW-1:0]              wr_key_strb_o,
    output logic                                     wr_key_share_o
);

  localparam int unsigned BurstW = $bits(dpk_dma_burst_t);
  localparam int unsigned QueueCountW = $clog2(MaxWrites + 1);
  localparam int unsigned DoneCountW = $clog2(CmdSlots + 1);

  // write buffers
  logic [1:0] buf_push, buf_pop, buf_in_ready, buf_out_valid;
  logic [WordW+StrbW-1:0] buf_out[2];
  logic [BufCountW-1:0] buf_count[2];
  logic [BufCountW-1:0] claimed_q[2];
  dpk_strm_t strm_in[2];

  // burst queue in issue order
  logic queue_push, queue_pop, queue_ready, queue_valid;
  dpk_dma_burst_t queue_head;
  logic [QueueCountW-1:0] queue_count;

  // response trackers
  logic [1:0] resp_push, resp_pop, resp_ready, resp_valid, resp_cmd_end;
  logic [QueueCountW-1:0] resp_count[2];
  logic [1:0] resp_err_q;
  logic [1:0] done_push, done_ready, done_err;
  logic [DoneCountW-1:0] done_count[2];

  // data channel register
  logic w_valid_q, w_last_q, w_share_q, w_key_q, w_gap_q;
  logic [ WordW-1:0] w_data_q [2];
  logic [ StrbW-1:0] w_strb_q;
  logic [BeatsW-1:0] w_beat_q;
  logic w_load, w_next, w_burst_last, w_domain_ok;
  logic w_en;
  logic [StrbW-1:0] w_next_strb, w_head_strb;
  logic [1:0] w_select;

  logic b_beat, b_err;
  logic unused_counts;

  assign strm_in[0] = wr_strm0_i;
  assign strm_in[1] = wr_strm1_i;

  // per-domain buffers and claims
  for (genvar d = 0; d < 2; d++) begin : g_buffer
    logic claim, claim_en;

    assign buf_push[d] = en_i && !stop_i && strm_in[d].valid;
    assign buf_pop[d]  = en_i && w_next && !stop_i && w_select[d];

    dpk_fifo #(
        .Depth(WrBufDepth),
        .Width(WordW + StrbW)
    ) u_buf (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (en_i && (wipe_i || flush_i)),
        .in_valid_i (buf_push[d]),
        .in_ready_o (buf_in_ready[d]),
        .in_data_i  ({strm_in[d].strb, strm_in[d].data}),
        .out_valid_o(buf_out_valid[d]),
        .out_ready_i(buf_pop[d]),
        .out_data_o (buf_out[d]),
        .count_o    (buf_count[d])
    );

    assign claim = req_wr_issue_i && (req_burst_i.share == 1'(d));
    assign claim_en = en_i && (claim || buf_pop[d] || flush_i || wipe_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        claimed_q[d] <= '0;
      end else if (claim_en) begin
        if (flush_i || wipe_i) begin
          claimed_q[d] <= '0;
        end else begin
          claimed_q[d] <= claimed_q[d] + (claim ? BufCountW'(req_burst_i.beats) : '0) -
              BufCountW'(buf_pop[d]);
        end
      end
    end

    assign wr_req_avail_o[d] = (BufCountW + 1)'(buf_count[d]) - (BufCountW + 1)'(claimed_q[d]);
    assign wr_req_slot_ready_o[d] = queue_ready && resp_ready[d];
  end

  assign dma_wr_ready0_o = en_i && !stop_i && buf_in_ready[0];
  assign dma_wr_ready1_o = en_i && !stop_i && buf_in_ready[1];

  assign queue_push = en_i && req_wr_issue_i;
  assign queue_pop = en_i && w_next && w_burst_last;

  dpk_fifo #(
      .Depth(MaxWrites),
      .Width(BurstW)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (en_i && flush_i),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (req_burst_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // write data register, zero between beats of different domains
  assign w_load = !w_valid_q || m_axi_wready_i;
  assign w_domain_ok = (queue_head.share == w_share_q) || w_gap_q;
  assign w_next = w_load && queue_valid && w_domain_ok &&
      (stop_i || buf_out_valid[queue_head.share]);
  assign w_burst_last = (w_beat_q == queue_head.beats - 1'b1);
  assign w_select = w_next ? {queue_head.share, !queue_head.share} : 2'b00;

  // byte strobes come with each word, cut to the command's length; during a drain the started
  // bursts finish with empty strobes
  assign w_head_strb = buf_out[queue_head.share][WordW+:StrbW];
  assign w_next_strb = stop_i ? '0 : w_head_strb &
      ((w_burst_last && queue_head.cmd_end) ? queue_head.last_strb : {StrbW{1'b1}});

  assign w_en = en_i && (w_next || (w_valid_q && m_axi_wready_i) || flush_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_strb_q  <= '0;
      w_last_q  <= 1'b0;
      w_share_q <= 1'b0;
      w_key_q   <= 1'b0;
      w_gap_q   <= 1'b1;
      w_beat_q  <= '0;
    end else if (w_en) begin
      if (w_next && !flush_i) begin
        w_valid_q <= 1'b1;
        w_strb_q  <= w_next_strb;
        w_last_q  <= w_burst_last;
        w_share_q <= queue_head.share;
        w_key_q   <= queue_head.key;
        w_gap_q   <= 1'b0;
        w_beat_q  <= w_burst_last ? '0 : w_beat_q + 1'b1;
      end else begin
        w_valid_q <= 1'b0;
        w_strb_q  <= '0;
        w_last_q  <= 1'b0;
        w_key_q   <= 1'b0;
        w_gap_q   <= 1'b1;
        if (flush_i) w_beat_q <= '0;
      end
    end
  end

  // one data register per domain, so the bus merge sees at most one nonzero input
  for (genvar d = 0; d < 2; d++) begin : g_data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w_data_q[d] <= '0;
      end else if (w_en) begin
        w_data_q[d] <= (w_next && !flush_i && !stop_i && w_select[d]) ? buf_out[d][WordW-1:0] : '0;
      end
    end
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o = w_data_q[0] | w_data_q[1];
  assign m_axi_wstrb_o = w_strb_q;
  assign m_axi_wlast_o = w_last_q;

  assign wr_key_strb_o = (w_valid_q && w_key_q && m_axi_wready_i) ? w_strb_q : '0;
  assign wr_key_share_o = w_share_q;

  // write responses, in order within each domain
  assign m_axi_bready_o = en_i;
  assign b_beat = m_axi_bvalid_i && en_i;
  assign b_err = m_axi_bresp_i[1];

  for (genvar d = 0; d < 2; d++) begin : g_response
    logic resp_en;

    assign resp_push[d] = en_i && req_wr_issue_i && (req_burst_i.share == 1'(d));
    assign resp_pop[d]  = b_beat && (m_axi_bid_i[0] == 1'(d)) && resp_valid[d];

    dpk_fifo #(
        .Depth(MaxWrites),
        .Width(1)
    ) u_resp (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (en_i && flush_i),
        .in_valid_i (resp_push[d]),
        .in_ready_o (resp_ready[d]),
        .in_data_i  (req_burst_i.cmd_end),
        .out_valid_o(resp_valid[d]),
        .out_ready_i(resp_pop[d]),
        .out_data_o (resp_cmd_end[d]),
        .count_o    (resp_count[d])
    );

    assign resp_en = en_i && (resp_pop[d] || flush_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        resp_err_q[d] <= 1'b0;
      end else if (resp_en) begin
        resp_err_q[d] <= !flush_i && !resp_cmd_end[d] && (resp_err_q[d] || b_err);
      end
    end

    assign done_push[d] = resp_pop[d] && resp_cmd_end[d] && !stop_i;
    assign done_err[d]  = resp_err_q[d] || b_err;

    dpk_fifo #(
        .Depth(CmdSlots),
        .Width(1)
    ) u_done (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (en_i && flush_i),
        .in_valid_i (done_push[d]),
        .in_ready_o (done_ready[d]),
        .in_data_i  (done_err[d]),
        .out_valid_o(wr_done_valid_o[d]),
        .out_ready_i(en_i && done_wr_pop_i[d]),
        .out_data_o (wr_done_err_o[d]),
        .count_o    (done_count[d])
    );
  end

  assign wr_idle_o = !queue_valid && !w_valid_q && !resp_valid[0] && !resp_valid[1];

  // words in a buffer, a burst or response pending, or a completion not yet taken
  assign wr_busy_o = !wr_idle_o || (buf_count[0] != '0) || (buf_count[1] != '0)
      || (wr_done_valid_o != '0);

  // the command tracker bounds these, and the stream's last flag is not used
  assign unused_counts = ^{queue_count, resp_count[0], resp_count[1], done_count[0], done_count[1],
                           done_ready, strm_in[0].last, strm_in[1].last, m_axi_bid_i[AxiIdW-1:1],
                           m_axi_bresp_i[0]};

endmodule
