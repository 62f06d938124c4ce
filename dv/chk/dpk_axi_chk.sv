module dpk_axi_chk
  import dpk_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                m_axi_awvalid_o,
    input logic                m_axi_awready_i,
    input logic [  AxiIdW-1:0] m_axi_awid_o,
    input logic [AxiAddrW-1:0] m_axi_awaddr_o,
    input logic [         7:0] m_axi_awlen_o,
    input logic [         2:0] m_axi_awsize_o,
    input logic [         1:0] m_axi_awburst_o,
    input logic [         3:0] m_axi_awcache_o,
    input logic [         2:0] m_axi_awprot_o,
    input logic                m_axi_wvalid_o,
    input logic                m_axi_wready_i,
    input logic [   WordW-1:0] m_axi_wdata_o,
    input logic [   StrbW-1:0] m_axi_wstrb_o,
    input logic                m_axi_wlast_o,
    input logic                m_axi_bvalid_i,
    input logic                m_axi_bready_o,
    input logic [  AxiIdW-1:0] m_axi_bid_i,
    input logic [         1:0] m_axi_bresp_i,
    input logic                m_axi_arvalid_o,
    input logic                m_axi_arready_i,
    input logic [  AxiIdW-1:0] m_axi_arid_o,
    input logic [AxiAddrW-1:0] m_axi_araddr_o,
    input logic [         7:0] m_axi_arlen_o,
    input logic [         2:0] m_axi_arsize_o,
    input logic [         1:0] m_axi_arburst_o,
    input logic [         3:0] m_axi_arcache_o,
    input logic [         2:0] m_axi_arprot_o,
    input logic                m_axi_rvalid_i,
    input logic                m_axi_rready_o,
    input logic [  AxiIdW-1:0] m_axi_rid_i,
    input logic [   WordW-1:0] m_axi_rdata_i,
    input logic [         1:0] m_axi_rresp_i,
    input logic                m_axi_rlast_i
);

  localparam int unsigned MaxReads = 8;
  localparam int unsigned MaxLen = 15;
  localparam int unsigned PageBytes = 4096;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [7:0]        len;
  } aw_entry_t;

  logic aw_hs, w_hs, b_hs, ar_hs, r_hs;
  logic [4:0] reads_q;
  logic read_domain_q;
  logic r_last_beat_q;
  logic r_domain_q;
  logic aw_new, aw_waiting_q;
  aw_entry_t aw_queue[$];
  logic [7:0] w_beats_q;
  logic [7:0] read_lens[$];
  int unsigned long_reads;
  int unsigned long_reads_most;
  logic w_domain_q, w_seen_q, w_gap_q;

  assign aw_hs = m_axi_awvalid_o && m_axi_awready_i;
  assign w_hs  = m_axi_wvalid_o && m_axi_wready_i;
  assign b_hs  = m_axi_bvalid_i && m_axi_bready_o;
  assign ar_hs = m_axi_arvalid_o && m_axi_arready_i;
  assign r_hs  = m_axi_rvalid_i && m_axi_rready_o;

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // handshake stability
  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o &&
      $stable(
      {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o,
               m_axi_awcache_o, m_axi_awprot_o}
  ));

  w_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o &&
      $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ));

  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o &&
      $stable(
      {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o,
               m_axi_arcache_o, m_axi_arprot_o}
  ));

  r_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i &&
      $stable(
      {m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}
  ));

  b_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_bvalid_i && !m_axi_bready_o |=> m_axi_bvalid_i && $stable(
      {m_axi_bid_i, m_axi_bresp_i}
  ));

  valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o, m_axi_bready_o, m_axi_rready_o}
  ));

  // burst shape
  ar_shape_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |->
      (m_axi_arlen_o <= 8'(MaxLen)) && (m_axi_arsize_o == 3'd3) && (m_axi_arburst_o == 2'b01) &&
      (m_axi_arcache_o == 4'b0010) && (m_axi_arprot_o == 3'b000) && (m_axi_araddr_o[2:0] == 3'b000) &&
      (m_axi_arid_o[AxiIdW-1:1] == '0));

  aw_shape_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |->
      (m_axi_awlen_o <= 8'(MaxLen)) && (m_axi_awsize_o == 3'd3) && (m_axi_awburst_o == 2'b01) &&
      (m_axi_awcache_o == 4'b0010) && (m_axi_awprot_o == 3'b000) && (m_axi_awaddr_o[2:0] == 3'b000) &&
      (m_axi_awid_o[AxiIdW-1:1] == '0));

  ar_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |->
      (32'(m_axi_araddr_o[11:0]) + 32'(m_axi_arlen_o) * 8 + 8) <= PageBytes);

  aw_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |->
      (32'(m_axi_awaddr_o[11:0]) + 32'(m_axi_awlen_o) * 8 + 8) <= PageBytes);

  // reads in flight, one share domain at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
      read_domain_q <= 1'b0;
      r_last_beat_q <= 1'b0;
      r_domain_q <= 1'b0;
    end else begin
      reads_q <= reads_q + 5'(ar_hs) - 5'(r_hs && m_axi_rlast_i);
      if (ar_hs) read_domain_q <= m_axi_arid_o[0];
      r_last_beat_q <= r_hs;
      if (r_hs) r_domain_q <= m_axi_rid_i[0];
    end
  end

  reads_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_q <= 5'(MaxReads));

  read_one_domain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_hs && (reads_q != '0) |-> m_axi_arid_o[0] == read_domain_q);

  read_gap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_hs && (m_axi_arid_o[0] != r_domain_q) |->
      !r_last_beat_q && !(r_hs && (m_axi_rid_i[0] != m_axi_arid_o[0])));

  // sixteen-beat reads in flight, for the testbenches' throughput goals
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_lens.delete();
      long_reads <= 0;
    end else begin
      int unsigned count;
      count = long_reads;
      if (r_hs && m_axi_rlast_i && (read_lens.size() != 0)) begin
        if (read_lens.pop_front() == 8'(MaxLen)) count--;
      end
      if (ar_hs) begin
        read_lens.push_back(m_axi_arlen_o);
        if (m_axi_arlen_o == 8'(MaxLen)) count++;
      end
      long_reads <= count;
      if (count > long_reads_most) long_reads_most <= count;
    end
  end

  initial long_reads_most = 0;

  r_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_hs |-> (reads_q != '0) && (m_axi_rid_i[0] == read_domain_q));

  // write bursts follow their addresses, in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aw_waiting_q <= 1'b0;
    else aw_waiting_q <= m_axi_awvalid_o && !m_axi_awready_i;
  end

  assign aw_new = m_axi_awvalid_o && !aw_waiting_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_beats_q <= '0;
      w_domain_q <= 1'b0;
      w_seen_q <= 1'b0;
      w_gap_q <= 1'b0;
    end else begin
      if (m_axi_wvalid_o) begin
        if (aw_queue.size() == 0 && !aw_new) begin
          $error("dpk_axi_chk: write data ahead of its address");
        end else begin
          aw_entry_t head;
          head = (aw_queue.size() != 0) ? aw_queue[0] : '{id: m_axi_awid_o, len: m_axi_awlen_o};
          if (w_seen_q && (head.id[0] != w_domain_q) && !w_gap_q) begin
            $error("dpk_axi_chk: no zero cycle between write data of share %0d and share %0d",
                   w_domain_q, head.id[0]);
          end
          if (m_axi_wlast_o != (w_beats_q == head.len)) begin
            $error("dpk_axi_chk: WLAST %0b on beat %0d of a burst of length %0d", m_axi_wlast_o,
                   w_beats_q, head.len);
          end
          w_domain_q <= head.id[0];
          w_seen_q <= 1'b1;
          w_gap_q <= 1'b0;
        end
      end else if ((m_axi_wdata_o == '0) && (m_axi_wstrb_o == '0)) begin
        w_gap_q <= 1'b1;
      end
      if (aw_new) aw_queue.push_back('{id: m_axi_awid_o, len: m_axi_awlen_o});
      if (w_hs) begin
        if (m_axi_wlast_o) begin
          w_beats_q <= '0;
          if (aw_queue.size() != 0) void'(aw_queue.pop_front());
        end else begin
          w_beats_q <= w_beats_q + 1'b1;
        end
      end
    end
  end

  /* verilator lint_on SYNCASYNCNET */

  logic unused_inputs;
  assign unused_inputs = ^{aw_hs, b_hs, m_axi_bid_i, m_axi_bresp_i, m_axi_rdata_i, m_axi_rresp_i};

endmodule

bind dpk_dma dpk_axi_chk u_axi_chk (.*);
