// block ports
logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
logic s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready;
logic s_axil_rvalid, s_axil_rready;
logic [11:0] s_axil_awaddr, s_axil_araddr;
logic [2:0] s_axil_awprot, s_axil_arprot;
logic [31:0] s_axil_wdata, s_axil_rdata;
logic [3:0] s_axil_wstrb;
logic [1:0] s_axil_bresp, s_axil_rresp;

logic m_axi_awvalid, m_axi_awready, m_axi_wvalid, m_axi_wready, m_axi_wlast;
logic m_axi_bvalid, m_axi_bready, m_axi_arvalid, m_axi_arready;
logic m_axi_rvalid, m_axi_rready, m_axi_rlast;
logic [3:0] m_axi_awid, m_axi_bid, m_axi_arid, m_axi_rid;
logic [31:0] m_axi_awaddr, m_axi_araddr;
logic [7:0] m_axi_awlen, m_axi_arlen, m_axi_wstrb;
logic [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
logic [1:0] m_axi_awburst, m_axi_arburst, m_axi_bresp, m_axi_rresp;
logic [3:0] m_axi_awcache, m_axi_arcache;
logic [63:0] m_axi_wdata, m_axi_rdata;

logic entropy_valid, entropy_ready;
logic [63:0] entropy_data;
logic key_valid, key_ready, key_share;
logic [255:0] key_data;
logic [3:0] key_ctx;
logic irq;

dpk_top dut (
  .clk_i           (clk),
  .rst_ni          (rst_n),
  .alarm_i         (alarm),
  .s_axil_awvalid_i(s_axil_awvalid),
  .s_axil_awready_o(s_axil_awready),
  .s_axil_awaddr_i (s_axil_awaddr),
  .s_axil_awprot_i (s_axil_awprot),
  .s_axil_wvalid_i (s_axil_wvalid),
  .s_axil_wready_o (s_axil_wready),
  .s_axil_wdata_i  (s_axil_wdata),
  .s_axil_wstrb_i  (s_axil_wstrb),
  .s_axil_bvalid_o (s_axil_bvalid),
  .s_axil_bready_i (s_axil_bready),
  .s_axil_bresp_o  (s_axil_bresp),
  .s_axil_arvalid_i(s_axil_arvalid),
  .s_axil_arready_o(s_axil_arready),
  .s_axil_araddr_i (s_axil_araddr),
  .s_axil_arprot_i (s_axil_arprot),
  .s_axil_rvalid_o (s_axil_rvalid),
  .s_axil_rready_i (s_axil_rready),
  .s_axil_rdata_o  (s_axil_rdata),
  .s_axil_rresp_o  (s_axil_rresp),
  .m_axi_awvalid_o (m_axi_awvalid),
  .m_axi_awready_i (m_axi_awready),
  .m_axi_awid_o    (m_axi_awid),
  .m_axi_awaddr_o  (m_axi_awaddr),
  .m_axi_awlen_o   (m_axi_awlen),
  .m_axi_awsize_o  (m_axi_awsize),
  .m_axi_awburst_o (m_axi_awburst),
  .m_axi_awcache_o (m_axi_awcache),
  .m_axi_awprot_o  (m_axi_awprot),
  .m_axi_wvalid_o  (m_axi_wvalid),
  .m_axi_wready_i  (m_axi_wready),
  .m_axi_wdata_o   (m_axi_wdata),
  .m_axi_wstrb_o   (m_axi_wstrb),
  .m_axi_wlast_o   (m_axi_wlast),
  .m_axi_bvalid_i  (m_axi_bvalid),
  .m_axi_bready_o  (m_axi_bready),
  .m_axi_bid_i     (m_axi_bid),
  .m_axi_bresp_i   (m_axi_bresp),
  .m_axi_arvalid_o (m_axi_arvalid),
  .m_axi_arready_i (m_axi_arready),
  .m_axi_arid_o    (m_axi_arid),
  .m_axi_araddr_o  (m_axi_araddr),
  .m_axi_arlen_o   (m_axi_arlen),
  .m_axi_arsize_o  (m_axi_arsize),
  .m_axi_arburst_o (m_axi_arburst),
  .m_axi_arcache_o (m_axi_arcache),
  .m_axi_arprot_o  (m_axi_arprot),
  .m_axi_rvalid_i  (m_axi_rvalid),
  .m_axi_rready_o  (m_axi_rready),
  .m_axi_rid_i     (m_axi_rid),
  .m_axi_rdata_i   (m_axi_rdata),
  .m_axi_rresp_i   (m_axi_rresp),
  .m_axi_rlast_i   (m_axi_rlast),
  .entropy_valid_i (entropy_valid),
  .entropy_ready_o (entropy_ready),
  .entropy_data_i  (entropy_data),
  .key_valid_o     (key_valid),
  .key_ready_i     (key_ready),
  .key_data_o      (key_data),
  .key_ctx_o       (key_ctx),
  .key_share_o     (key_share),
  .irq_o           (irq)
);

// bus models, all reset with the block
dpk_tb_axil_driver u_axil (
  .clk_i    (clk),
  .rst_ni   (rst_n),
  .awvalid_o(s_axil_awvalid),
  .awready_i(s_axil_awready),
  .awaddr_o (s_axil_awaddr),
  .awprot_o (s_axil_awprot),
  .wvalid_o (s_axil_wvalid),
  .wready_i (s_axil_wready),
  .wdata_o  (s_axil_wdata),
  .wstrb_o  (s_axil_wstrb),
  .bvalid_i (s_axil_bvalid),
  .bready_o (s_axil_bready),
  .bresp_i  (s_axil_bresp),
  .arvalid_o(s_axil_arvalid),
  .arready_i(s_axil_arready),
  .araddr_o (s_axil_araddr),
  .arprot_o (s_axil_arprot),
  .rvalid_i (s_axil_rvalid),
  .rready_o (s_axil_rready),
  .rdata_i  (s_axil_rdata),
  .rresp_i  (s_axil_rresp)
);

dpk_tb_axi_mem u_mem (
  .clk_i    (clk),
  .rst_ni   (rst_n),
  .awvalid_i(m_axi_awvalid),
  .awready_o(m_axi_awready),
  .awid_i   (m_axi_awid),
  .awaddr_i (m_axi_awaddr),
  .awlen_i  (m_axi_awlen),
  .awsize_i (m_axi_awsize),
  .awburst_i(m_axi_awburst),
  .awcache_i(m_axi_awcache),
  .awprot_i (m_axi_awprot),
  .wvalid_i (m_axi_wvalid),
  .wready_o (m_axi_wready),
  .wdata_i  (m_axi_wdata),
  .wstrb_i  (m_axi_wstrb),
  .wlast_i  (m_axi_wlast),
  .bvalid_o (m_axi_bvalid),
  .bready_i (m_axi_bready),
  .bid_o    (m_axi_bid),
  .bresp_o  (m_axi_bresp),
  .arvalid_i(m_axi_arvalid),
  .arready_o(m_axi_arready),
  .arid_i   (m_axi_arid),
  .araddr_i (m_axi_araddr),
  .arlen_i  (m_axi_arlen),
  .arsize_i (m_axi_arsize),
  .arburst_i(m_axi_arburst),
  .arcache_i(m_axi_arcache),
  .arprot_i (m_axi_arprot),
  .rvalid_o (m_axi_rvalid),
  .rready_i (m_axi_rready),
  .rid_o    (m_axi_rid),
  .rdata_o  (m_axi_rdata),
  .rresp_o  (m_axi_rresp),
  .rlast_o  (m_axi_rlast)
);
