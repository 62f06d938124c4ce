module dpk_dma_req
  import dpk_pkg::*;
  import dpk_dma_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       en_i,
    input  logic                                       stop_i,
    // command port
    input  logic                                       cmd_valid_i,
    input  dpk_dma_cmd_t                               cmd_i,
    output logic                                       cmd_ready_o,
    input  dpk_window_t                                window_i,
    // command tracker
    output logic                                       req_track_push_o,
    output dpk_dma_track_t                             req_track_entry_o,
    input  logic                                       track_req_ready_i,
    output logic                                       req_busy_o,
    // read side state
    input  logic           [         1:0][ RdCountW:0] rd_req_free_i,
    input  logic                                       rd_req_slot_ready_i,
    input  logic                                       rd_req_idle_i,
    input  logic                                       rd_req_share_i,
    output logic                                       req_rd_issue_o,
    output dpk_dma_burst_t                             req_rd_burst_o,
    // write side state
    input  logic           [         1:0][BufCountW:0] wr_req_avail_i,
    input  logic           [         1:0]              wr_req_slot_ready_i,
    output logic                                       req_wr_issue_o,
    output dpk_dma_burst_t                             req_wr_burst_o,
    // read address channel
    output logic                                       m_axi_arvalid_o,
    input  logic                                       m_axi_arready_i,
    output logic           [  AxiIdW-1:0]              m_axi_arid_o,
    output logic           [AxiAddrW-1:0]              m_axi_araddr_o,
    output logic           [         7:0]              m_axi_arlen_o,
    // write address channel
    output logic                                       m_axi_awvalid_o,
    input  logic                                       m_axi_awready_i,
    output logic           [  AxiIdW-1:0]              m_axi_awid_o,
    output logic           [AxiAddrW-1:0]              m_axi_awaddr_o,
    output logic           [         7:0]              m_axi_awlen_o
);

  // check stage
  logic chk_valid_q;
  dpk_dma_cmd_t chk_cmd_q;
  dpk_window_t chk_window_q;
  logic [AxiAddrW:0] chk_end;
  logic chk_in_window, chk_empty, chk_needs_split, chk_advance, chk_en;

  // address generators, one per direction
  logic [1:0] gen_valid_q, gen_share_q, gen_key_q, gen_burst_end, gen_ok, gen_issue, gen_load;
  logic [BusWordAddrW-1:0] gen_word_q[2];
  logic [CmdWordsW-1:0] gen_left_q[2];
  logic [StrbW-1:0] gen_strb_q[2];
  logic [BeatsW-1:0] gen_beats[2];
  dpk_dma_burst_t gen_burst[2];
  logic chk_write;

  // address channel registers
  logic ar_valid_q, aw_valid_q;
  logic [AxiIdW-1:0] ar_id_q, aw_id_q;
  logic [AxiAddrW-1:0] ar_addr_q, aw_addr_q;
  logic [7:0] ar_len_q, aw_len_q;
  logic ar_free, aw_free;

  // window check, against the window given with the command
  assign chk_end = {1'b0, chk_cmd_q.addr} + (AxiAddrW + 1)'(chk_cmd_q.bytes);
  assign chk_in_window = !chk_window_q.check || ((chk_window_q.limit > chk_window_q.base) &&
      (chk_cmd_q.addr >= chk_window_q.base) && (chk_end <= {1'b0, chk_window_q.limit}));
  assign chk_empty = (chk_cmd_q.bytes == '0);
  assign chk_needs_split = chk_in_window && !chk_empty;

  assign chk_write = chk_cmd_q.write;
  // a split command waits until its generator is free, one cycle after the last burst, so the
  // burst arithmetic of one generator does not feed the load of the other in the same cycle
  assign chk_advance = chk_valid_q && !stop_i && track_req_ready_i && (!chk_needs_split ||
      !gen_valid_q[chk_write]);

  assign cmd_ready_o = en_i && !stop_i && (!chk_valid_q || chk_advance);

  assign chk_en = en_i && ((cmd_valid_i && cmd_ready_o) || chk_advance || stop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q  <= 1'b0;
      chk_cmd_q    <= '0;
      chk_window_q <= '0;
    end else if (chk_en) begin
      chk_valid_q <= cmd_valid_i && cmd_ready_o;
      if (cmd_valid_i && cmd_ready_o) begin
        chk_cmd_q    <= cmd_i;
        chk_window_q <= window_i;
      end
    end
  end

  assign req_track_push_o = en_i && chk_advance;
  assign req_track_entry_o = '{
          write: chk_cmd_q.write,
          share: chk_cmd_q.share,
          window_err: !chk_in_window,
          empty: chk_empty
      };

  assign ar_free = !ar_valid_q || m_axi_arready_i;
  assign aw_free = !aw_valid_q || m_axi_awready_i;

  // a read waits for its whole burst to fit, and a domain change waits for the other domain to drain
  assign gen_ok[0] = ar_free && rd_req_slot_ready_i &&
      (rd_req_idle_i || (rd_req_share_i == gen_share_q[0])) &&
      ((RdCountW + 1)'(gen_beats[0]) <= rd_req_free_i[gen_share_q[0]]);

  // a write waits until its words sit in the buffer
  assign gen_ok[1] = aw_free && wr_req_slot_ready_i[gen_share_q[1]] &&
      ((BufCountW + 1)'(gen_beats[1]) <= wr_req_avail_i[gen_share_q[1]]);

  for (genvar d = 0; d < 2; d++) begin : g_gen
    logic [PageWordW:0] page_left;
    logic gen_en;

    // burst split at 16 beats and at 4 KB pages
    assign page_left = (PageWordW + 1)'(PageWords) - {1'b0, gen_word_q[d][PageWordW-1:0]};

    always_comb begin
      gen_beats[d] = BeatsW'(MaxBeats);
      if (gen_left_q[d] < CmdWordsW'(gen_beats[d])) gen_beats[d] = BeatsW'(gen_left_q[d]);
      if (page_left < (PageWordW + 1)'(gen_beats[d])) gen_beats[d] = BeatsW'(page_left);
    end

    assign gen_burst_end[d] = (gen_left_q[d] == CmdWordsW'(gen_beats[d]));
    assign gen_issue[d] = en_i && gen_valid_q[d] && !stop_i && gen_ok[d];
    assign gen_load[d] = en_i && chk_advance && chk_needs_split && (chk_write == 1'(d));
    assign gen_en = gen_issue[d] || gen_load[d] || (en_i && stop_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gen_valid_q[d] <= 1'b0;
        gen_share_q[d] <= 1'b0;
        gen_key_q[d]   <= 1'b0;
        gen_word_q[d]  <= '0;
        gen_left_q[d]  <= '0;
        gen_strb_q[d]  <= '0;
      end else if (gen_en) begin
        if (stop_i) begin
          gen_valid_q[d] <= 1'b0;
        end else if (gen_load[d]) begin
          gen_valid_q[d] <= 1'b1;
          gen_share_q[d] <= chk_cmd_q.share;
          gen_key_q[d]   <= chk_cmd_q.key;
          gen_word_q[d]  <= chk_cmd_q.addr[AxiAddrW-1:3];
          gen_left_q[d]  <= CmdWordsW'(({1'b0, chk_cmd_q.bytes} + 17'd7) >> 3);
          gen_strb_q[d]  <= last_strb_of(chk_cmd_q.bytes[2:0]);
        end else begin
          gen_valid_q[d] <= !gen_burst_end[d];
          gen_word_q[d]  <= gen_word_q[d] + BusWordAddrW'(gen_beats[d]);
          gen_left_q[d]  <= gen_left_q[d] - CmdWordsW'(gen_beats[d]);
        end
      end
    end

    assign gen_burst[d] = '{
            share: gen_share_q[d],
            beats: gen_beats[d],
            cmd_end: gen_burst_end[d],
            last_strb: gen_strb_q[d],
            key: gen_key_q[d]
        };
  end

  assign req_rd_issue_o = gen_issue[0];
  assign req_wr_issue_o = gen_issue[1];
  assign req_rd_burst_o = gen_burst[0];
  assign req_wr_burst_o = gen_burst[1];

  // read address register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
    end else if (en_i && ((ar_valid_q && m_axi_arready_i) || req_rd_issue_o)) begin
      ar_valid_q <= req_rd_issue_o;
      if (req_rd_issue_o) begin
        ar_id_q   <= AxiIdW'(gen_share_q[0]);
        ar_addr_q <= {gen_word_q[0], 3'b000};
        ar_len_q  <= 8'(gen_beats[0] - 1'b1);
      end
    end
  end

  // write address register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
    end else if (en_i && ((aw_valid_q && m_axi_awready_i) || req_wr_issue_o)) begin
      aw_valid_q <= req_wr_issue_o;
      if (req_wr_issue_o) begin
        aw_id_q   <= AxiIdW'(gen_share_q[1]);
        aw_addr_q <= {gen_word_q[1], 3'b000};
        aw_len_q  <= 8'(gen_beats[1] - 1'b1);
      end
    end
  end

  // a command in the check stage, bursts left to issue or an address on the bus
  assign req_busy_o = chk_valid_q || (gen_valid_q != '0) || ar_valid_q || aw_valid_q;

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o = ar_id_q;
  assign m_axi_araddr_o = ar_addr_q;
  assign m_axi_arlen_o = ar_len_q;
  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = aw_id_q;
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = aw_len_q;

endmodule
