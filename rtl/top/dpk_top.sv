module dpk_top
  import dpk_pkg::*;
  import dpk_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic alarm_i,

    // registers
    input  logic                s_axil_awvalid_i,
    output logic                s_axil_awready_o,
    input  logic [RegAddrW-1:0] s_axil_awaddr_i,
    input  logic [         2:0] s_axil_awprot_i,
    input  logic                s_axil_wvalid_i,
    output logic                s_axil_wready_o,
    input  logic [        31:0] s_axil_wdata_i,
    input  logic [         3:0] s_axil_wstrb_i,
    output logic                s_axil_bvalid_o,
    input  logic                s_axil_bready_i,
    output logic [         1:0] s_axil_bresp_o,
    input  logic                s_axil_arvalid_i,
    output logic                s_axil_arready_o,
    input  logic [RegAddrW-1:0] s_axil_araddr_i,
    input  logic [         2:0] s_axil_arprot_i,
    output logic                s_axil_rvalid_o,
    input  logic                s_axil_rready_i,
    output logic [        31:0] s_axil_rdata_o,
    output logic [         1:0] s_axil_rresp_o,

    // memory
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output logic [   WordW-1:0] m_axi_wdata_o,
    output logic [   StrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [   WordW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,

    // entropy source
    input  logic             entropy_valid_i,
    output logic             entropy_ready_o,
    input  logic [WordW-1:0] entropy_data_i,

    // private key port
    output logic            key_valid_o,
    input  logic            key_ready_i,
    output logic [KeyW-1:0] key_data_o,
    output logic [CtxW-1:0] key_ctx_o,
    output logic            key_share_o,

    output logic irq_o
);

  logic rst_n;
  logic alarm;

  // host and sequencer
  logic host_seq_start;
  dpk_desc_t host_seq_desc;
  dpk_param_t host_seq_param;
  logic [CtxW-1:0] host_seq_ctx;
  logic host_seq_abort;
  logic seq_host_done;
  dpk_status_e seq_host_status;
  logic seq_host_ready;

  // key delivery, counted by the host against the descriptor
  logic [StrbW-1:0] dma_host_key_strb;
  logic dma_host_key_share, key_host_give, cmp_seq_key_ok;
  assign key_host_give = key_valid_o && key_ready_i;
  dpk_host_pkg::dpk_prng_cfg_t host_prng_cfg;

  dpk_param_t seq_all_param;
  dpk_unit_vec_t seq_all_unit_en;
  dpk_unit_vec_t seq_all_gate;
  logic [MaxLanes-1:0] seq_mul_lane_gate;
  logic seq_dma_gate_next;
  dpk_unit_vec_t seq_all_start;
  dpk_unit_vec_t seq_all_clear;
  dpk_unit_vec_t all_seq_done;
  dpk_keccak_cmd_t seq_keccak_cmd;
  dpk_samp_cmd_t seq_samp_cmd;
  dpk_mul_cmd_t seq_mul_cmd;
  dpk_rm_cmd_t seq_rm_cmd;
  dpk_rs_cmd_t seq_rs_cmd;
  dpk_cmp_cmd_t seq_cmp_cmd;

  // decoders and encoders
  dpk_acc_rd_req_t rm_acc0_rd, rm_acc1_rd;
  dpk_acc_wr_req_t rm_acc0_wr, rm_acc1_wr;
  dpk_sym_t rm_rs_sym0, rm_rs_sym1, rs_rm_sym0, rs_rm_sym1;
  logic rs_rm_ready, rm_rs_ready;
  dpk_strm_t scratch_rs_strm0, scratch_rs_strm1, rs_scratch_strm0, rs_scratch_strm1;
  logic rs_scratch_ready, scratch_rs_ready;
  logic rm_prng_draw, rs_prng_draw;

  // compare unit
  dpk_strm_t acc_cmp_strm0, acc_cmp_strm1, ct_cmp_strm;
  dpk_strm_t keccak_cmp_strm0, keccak_cmp_strm1, cmp_wr_strm0, cmp_wr_strm1;
  dpk_strm_t scratch_cmp_strm0, scratch_cmp_strm1;
  logic cmp_acc_ready, cmp_ct_ready, cmp_keccak_ready, wr_cmp_ready, cmp_scratch_ready;
  logic cmp_prng_draw;
  dpk_draw_cmd_t seq_prng_draw_cmd;
  dpk_route_cfg_t seq_route_cfg;
  logic seq_route_zero;
  logic seq_route_zero_all;
  logic seq_route_flush;
  logic dma_busy;
  logic [CtAddrW-1:0] seq_route_zero_addr;

  // dma
  logic host_dma_cmd_valid;
  dpk_dma_cmd_t host_dma_cmd;
  logic dma_host_cmd_ready;
  logic dma_host_done;
  logic [1:0] dma_host_err;
  dpk_window_t host_dma_window;
  dpk_strm_t dma_host_strm;
  logic host_dma_ready;
  dpk_strm_t host_dma_strm;
  logic dma_host_ready;
  logic host_dma_owner;
  logic seq_dma_cmd_valid;
  dpk_dma_cmd_t seq_dma_cmd;
  logic dma_seq_cmd_ready;
  logic dma_seq_done;
  logic [1:0] dma_seq_err;
  logic route_dma_cmd_valid;
  dpk_dma_cmd_t route_dma_cmd;
  logic dma_route_cmd_ready;
  logic dma_route_done;
  logic [1:0] dma_route_err;
  dpk_strm_t dma_rd_strm0, dma_rd_strm1;
  logic route_dma_rd_ready0, route_dma_rd_ready1;
  dpk_strm_t route_dma_wr_strm0, route_dma_wr_strm1;
  logic dma_wr_ready0, dma_wr_ready1;

  // prng
  logic seq_prng_reseed;
  logic prng_seq_ready;
  logic seq_prng_boundary;
  logic prng_seq_err;
  logic [PrngCountW-1:0] prng_seq_left;
  dpk_strm_t prng_draw_strm0, prng_draw_strm1;
  logic draw_prng_ready;

  // keccak
  dpk_strm_t route_keccak_abs_strm0, route_keccak_abs_strm1;
  logic keccak_abs_ready;
  dpk_strm_t keccak_sqz_strm0, keccak_sqz_strm1;
  logic sqz_ready;

  // samplers
  dpk_strm_t keccak_samp_strm0, keccak_samp_strm1;
  logic samp_keccak_ready;
  dpk_coef_req_t samp_coef0_req, samp_coef1_req;
  dpk_dense_req_t samp_dense_req;

  // multiplier
  dpk_coef_req_t mul_coef0_req, mul_coef1_req;
  dpk_dense_req_t mul_dense_req[MaxLanes];
  dpk_acc_rd_req_t mul_acc0_rd, mul_acc1_rd;
  dpk_acc_wr_req_t mul_acc0_wr, mul_acc1_wr;

  // rams
  dpk_coef_req_t coef0_req, coef1_req;
  logic [CoefW-1:0] coef0_rdata, coef1_rdata;
  dpk_dense_req_t dense_req[MaxLanes];
  logic [WordW-1:0] dense_rdata[MaxLanes];
  dpk_acc_rd_req_t acc0_rd, acc1_rd;
  dpk_acc_wr_req_t acc0_wr, acc1_wr;
  logic [WordW-1:0] acc0_rdata, acc1_rdata;
  dpk_scratch_req_t scratch0_req, scratch1_req;
  logic [WordW-1:0] scratch0_rdata, scratch1_rdata;
  dpk_ct_req_t ct_req;
  logic [WordW-1:0] ct_rdata;
  logic ram_any_cs;

  dpk_host u_host (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alarm_i             (alarm_i),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (s_axil_awready_o),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_awprot_i     (s_axil_awprot_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (s_axil_wready_o),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_bvalid_o     (s_axil_bvalid_o),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_bresp_o      (s_axil_bresp_o),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (s_axil_arready_o),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_arprot_i     (s_axil_arprot_i),
      .s_axil_rvalid_o     (s_axil_rvalid_o),
      .s_axil_rready_i     (s_axil_rready_i),
      .s_axil_rdata_o      (s_axil_rdata_o),
      .s_axil_rresp_o      (s_axil_rresp_o),
      .irq_o               (irq_o),
      .host_all_rst_n_o    (rst_n),
      .host_all_alarm_o    (alarm),
      .host_dma_cmd_valid_o(host_dma_cmd_valid),
      .host_dma_cmd_o      (host_dma_cmd),
      .dma_host_cmd_ready_i(dma_host_cmd_ready),
      .dma_host_done_i     (dma_host_done),
      .dma_host_err_i      (dma_host_err),
      .dma_host_strm_i     (dma_host_strm),
      .host_dma_ready_o    (host_dma_ready),
      .host_dma_strm_o     (host_dma_strm),
      .dma_host_ready_i    (dma_host_ready),
      .host_dma_window_o   (host_dma_window),
      .host_dma_owner_o    (host_dma_owner),
      .host_seq_start_o    (host_seq_start),
      .host_seq_desc_o     (host_seq_desc),
      .host_seq_param_o    (host_seq_param),
      .host_seq_ctx_o      (host_seq_ctx),
      .host_seq_abort_o    (host_seq_abort),
      .seq_host_done_i     (seq_host_done),
      .seq_host_status_i   (seq_host_status),
      .seq_host_ready_i    (seq_host_ready),
      .dma_host_key_strb_i (dma_host_key_strb),
      .dma_host_key_share_i(dma_host_key_share),
      .key_host_give_i     (key_host_give),
      .key_host_share_i    (key_share_o),
      .host_prng_cfg_o     (host_prng_cfg)
  );

  dpk_seq u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .alarm_i              (alarm),
      .host_seq_start_i     (host_seq_start),
      .host_seq_desc_i      (host_seq_desc),
      .host_seq_param_i     (host_seq_param),
      .host_seq_ctx_i       (host_seq_ctx),
      .host_seq_abort_i     (host_seq_abort),
      .seq_host_done_o      (seq_host_done),
      .seq_host_status_o    (seq_host_status),
      .seq_host_ready_o     (seq_host_ready),
      .seq_all_param_o      (seq_all_param),
      .seq_all_en_o         (seq_all_unit_en),
      .seq_all_start_o      (seq_all_start),
      .seq_all_clear_o      (seq_all_clear),
      .all_seq_done_i       (all_seq_done),
      .seq_all_gate_o       (seq_all_gate),
      .seq_mul_lane_gate_o  (seq_mul_lane_gate),
      .seq_dma_gate_next_o  (seq_dma_gate_next),
      .seq_keccak_cmd_o     (seq_keccak_cmd),
      .seq_samp_cmd_o       (seq_samp_cmd),
      .seq_mul_cmd_o        (seq_mul_cmd),
      .seq_rm_cmd_o         (seq_rm_cmd),
      .seq_rs_cmd_o         (seq_rs_cmd),
      .seq_cmp_cmd_o        (seq_cmp_cmd),
      .cmp_seq_key_ok_i     (cmp_seq_key_ok),
      .seq_prng_draw_cmd_o  (seq_prng_draw_cmd),
      .seq_prng_reseed_o    (seq_prng_reseed),
      .prng_seq_ready_i     (prng_seq_ready),
      .seq_prng_boundary_o  (seq_prng_boundary),
      .prng_seq_err_i       (prng_seq_err),
      .prng_seq_left_i      (prng_seq_left),
      .seq_dma_cmd_valid_o  (seq_dma_cmd_valid),
      .seq_dma_cmd_o        (seq_dma_cmd),
      .dma_seq_cmd_ready_i  (dma_seq_cmd_ready),
      .dma_seq_done_i       (dma_seq_done),
      .dma_seq_err_i        (dma_seq_err),
      .seq_route_cfg_o      (seq_route_cfg),
      .seq_route_zero_o     (seq_route_zero),
      .seq_route_flush_o    (seq_route_flush),
      .seq_route_zero_all_o (seq_route_zero_all),
      .seq_route_zero_addr_o(seq_route_zero_addr)
  );

  // Unit clocks, each behind a gate opened by the sequencer. The host and the sequencer stay on the
  // free clock to answer the register port and the alarm. The rams take the route's clock, because
  // every ram port is driven through the route and every step that selects a ram enables it. The
  // dma gates its own clock.
  logic prng_clk, keccak_clk, conv_clk, samp_clk, mul_clk, rm_clk, rs_clk, cmp_clk, route_clk;

  dpk_clk_gate u_prng_gate (
      .clk_i(clk_i),
      .en_i (seq_all_gate[UnitPrng]),
      .clk_o(prng_clk)
  );

  dpk_clk_gate u_keccak_gate (
      .clk_i(clk_i),
      .en_i (seq_all_gate[UnitKeccak]),
      .clk_o(keccak_clk)
  );

  dpk_clk_gate u_conv_gate (
      .clk_i(clk_i),
      .en_i (seq_all_gate[UnitConv]),
      .clk_o(conv_clk)
  );

  dpk_clk_gate u_samp_gate (
      .clk_i(clk_i),
      .en_i (seq_all_gate[UnitSamp]),
      .clk_o(samp_clk)
  );

  dpk_clk_gate u_mul_gate (
      .clk_i(clk_i),
      .en_i (seq_all_gate[UnitMul]),
      .clk_o(mul_clk)
  );

  dpk_clk_gate u_rm_gate (
      .clk_i(clk_i),
      .en_i (seq_all_gate[UnitRm]),
      .clk_o(rm_clk)
  );

  dpk_clk_gate u_rs_gate (
      .clk_i(clk_i),
      .en_i (seq_all_gate[UnitRs]),
      .clk_o(rs_clk)
  );

  dpk_clk_gate u_cmp_gate (
      .clk_i(clk_i),
      .en_i (seq_all_gate[UnitCmp]),
      .clk_o(cmp_clk)
  );

  dpk_clk_gate u_route_gate (
      .clk_i(clk_i),
      .en_i (seq_all_gate[UnitRoute]),
      .clk_o(route_clk)
  );

  dpk_route u_route (
      .clk_i                   (route_clk),
      .rst_ni                  (rst_n),
      .seq_all_en_i            (seq_all_unit_en),
      .seq_route_start_i       (seq_all_start[UnitRoute]),
      .seq_route_clear_i       (seq_all_clear[UnitRoute]),
      .route_seq_done_o        (all_seq_done[UnitRoute]),
      .seq_route_cfg_i         (seq_route_cfg),
      .seq_route_zero_i        (seq_route_zero),
      .seq_route_zero_all_i    (seq_route_zero_all),
      .seq_route_flush_i       (seq_route_flush),
      .seq_route_zero_addr_i   (seq_route_zero_addr),
      .host_dma_cmd_valid_i    (host_dma_cmd_valid),
      .host_dma_cmd_i          (host_dma_cmd),
      .dma_host_cmd_ready_o    (dma_host_cmd_ready),
      .dma_host_done_o         (dma_host_done),
      .dma_host_err_o          (dma_host_err),
      .seq_dma_cmd_valid_i     (seq_dma_cmd_valid),
      .seq_dma_cmd_i           (seq_dma_cmd),
      .dma_seq_cmd_ready_o     (dma_seq_cmd_ready),
      .dma_seq_done_o          (dma_seq_done),
      .dma_seq_err_o           (dma_seq_err),
      .route_dma_cmd_valid_o   (route_dma_cmd_valid),
      .route_dma_cmd_o         (route_dma_cmd),
      .dma_route_cmd_ready_i   (dma_route_cmd_ready),
      .dma_route_done_i        (dma_route_done),
      .dma_route_err_i         (dma_route_err),
      .dma_rd_strm0_i          (dma_rd_strm0),
      .dma_rd_strm1_i          (dma_rd_strm1),
      .route_dma_rd_ready0_o   (route_dma_rd_ready0),
      .route_dma_rd_ready1_o   (route_dma_rd_ready1),
      .route_dma_wr_strm0_o    (route_dma_wr_strm0),
      .route_dma_wr_strm1_o    (route_dma_wr_strm1),
      .dma_wr_ready0_i         (dma_wr_ready0),
      .dma_wr_ready1_i         (dma_wr_ready1),
      .dma_host_strm_o         (dma_host_strm),
      .host_dma_ready_i        (host_dma_ready),
      .host_dma_strm_i         (host_dma_strm),
      .dma_host_ready_o        (dma_host_ready),
      .prng_draw_strm0_i       (prng_draw_strm0),
      .prng_draw_strm1_i       (prng_draw_strm1),
      .draw_prng_ready_o       (draw_prng_ready),
      .route_keccak_abs_strm0_o(route_keccak_abs_strm0),
      .route_keccak_abs_strm1_o(route_keccak_abs_strm1),
      .keccak_abs_ready_i      (keccak_abs_ready),
      .keccak_sqz_strm0_i      (keccak_sqz_strm0),
      .keccak_sqz_strm1_i      (keccak_sqz_strm1),
      .sqz_ready_o             (sqz_ready),
      .keccak_samp_strm0_o     (keccak_samp_strm0),
      .keccak_samp_strm1_o     (keccak_samp_strm1),
      .samp_keccak_ready_i     (samp_keccak_ready),
      .samp_coef0_req_i        (samp_coef0_req),
      .samp_coef1_req_i        (samp_coef1_req),
      .samp_dense_req_i        (samp_dense_req),
      .mul_coef0_req_i         (mul_coef0_req),
      .mul_coef1_req_i         (mul_coef1_req),
      .mul_dense_req_i         (mul_dense_req),
      .mul_acc0_rd_i           (mul_acc0_rd),
      .mul_acc0_wr_i           (mul_acc0_wr),
      .mul_acc1_rd_i           (mul_acc1_rd),
      .mul_acc1_wr_i           (mul_acc1_wr),
      .rm_acc0_rd_i            (rm_acc0_rd),
      .rm_acc0_wr_i            (rm_acc0_wr),
      .rm_acc1_rd_i            (rm_acc1_rd),
      .rm_acc1_wr_i            (rm_acc1_wr),
      .scratch_rs_strm0_o      (scratch_rs_strm0),
      .scratch_rs_strm1_o      (scratch_rs_strm1),
      .rs_scratch_ready_i      (rs_scratch_ready),
      .rs_scratch_strm0_i      (rs_scratch_strm0),
      .rs_scratch_strm1_i      (rs_scratch_strm1),
      .scratch_rs_ready_o      (scratch_rs_ready),
      .acc_cmp_strm0_o         (acc_cmp_strm0),
      .acc_cmp_strm1_o         (acc_cmp_strm1),
      .cmp_acc_ready_i         (cmp_acc_ready),
      .ct_cmp_strm_o           (ct_cmp_strm),
      .cmp_ct_ready_i          (cmp_ct_ready),
      .keccak_cmp_strm0_o      (keccak_cmp_strm0),
      .keccak_cmp_strm1_o      (keccak_cmp_strm1),
      .cmp_keccak_ready_i      (cmp_keccak_ready),
      .cmp_wr_strm0_i          (cmp_wr_strm0),
      .cmp_wr_strm1_i          (cmp_wr_strm1),
      .wr_cmp_ready_o          (wr_cmp_ready),
      .scratch_cmp_strm0_o     (scratch_cmp_strm0),
      .scratch_cmp_strm1_o     (scratch_cmp_strm1),
      .cmp_scratch_ready_i     (cmp_scratch_ready),
      .coef0_req_o             (coef0_req),
      .coef1_req_o             (coef1_req),
      .dense_req_o             (dense_req),
      .acc0_rd_o               (acc0_rd),
      .acc0_wr_o               (acc0_wr),
      .acc1_rd_o               (acc1_rd),
      .acc1_wr_o               (acc1_wr),
      .acc0_rdata_i            (acc0_rdata),
      .acc1_rdata_i            (acc1_rdata),
      .scratch0_req_o          (scratch0_req),
      .scratch1_req_o          (scratch1_req),
      .scratch0_rdata_i        (scratch0_rdata),
      .scratch1_rdata_i        (scratch1_rdata),
      .ct_req_o                (ct_req),
      .ct_rdata_i              (ct_rdata)
  );





  // dma, shared by the host between jobs
  // The dma registers its gate enable from the sequencer's next value, so the registered bit has
  // no reader here.
  logic dma_en;
  logic unused_dma_gate;
  assign unused_dma_gate = seq_all_gate[UnitDma];
  assign dma_en = host_dma_owner | seq_all_unit_en[UnitDma] | dma_busy;

  dpk_dma u_dma (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .seq_dma_en_i       (dma_en),
      .seq_dma_gate_next_i(seq_dma_gate_next),
      .seq_dma_clear_i    (seq_all_clear[UnitDma]),
      .alarm_i            (alarm),
      .cmd_valid_i        (route_dma_cmd_valid),
      .cmd_i              (route_dma_cmd),
      .cmd_ready_o        (dma_route_cmd_ready),
      .done_o             (dma_route_done),
      .busy_o             (dma_busy),
      .err_o              (dma_route_err),
      .window_i           (host_dma_window),
      .dma_rd_strm0_o     (dma_rd_strm0),
      .dma_rd_strm1_o     (dma_rd_strm1),
      .rd_ready0_i        (route_dma_rd_ready0),
      .rd_ready1_i        (route_dma_rd_ready1),
      .wr_strm0_i         (route_dma_wr_strm0),
      .wr_strm1_i         (route_dma_wr_strm1),
      .dma_wr_ready0_o    (dma_wr_ready0),
      .dma_wr_ready1_o    (dma_wr_ready1),
      .m_axi_awvalid_o    (m_axi_awvalid_o),
      .m_axi_awready_i    (m_axi_awready_i),
      .m_axi_awid_o       (m_axi_awid_o),
      .m_axi_awaddr_o     (m_axi_awaddr_o),
      .m_axi_awlen_o      (m_axi_awlen_o),
      .m_axi_awsize_o     (m_axi_awsize_o),
      .m_axi_awburst_o    (m_axi_awburst_o),
      .m_axi_awcache_o    (m_axi_awcache_o),
      .m_axi_awprot_o     (m_axi_awprot_o),
      .m_axi_wvalid_o     (m_axi_wvalid_o),
      .m_axi_wready_i     (m_axi_wready_i),
      .m_axi_wdata_o      (m_axi_wdata_o),
      .m_axi_wstrb_o      (m_axi_wstrb_o),
      .m_axi_wlast_o      (m_axi_wlast_o),
      .m_axi_bvalid_i     (m_axi_bvalid_i),
      .m_axi_bready_o     (m_axi_bready_o),
      .m_axi_bid_i        (m_axi_bid_i),
      .m_axi_bresp_i      (m_axi_bresp_i),
      .m_axi_arvalid_o    (m_axi_arvalid_o),
      .m_axi_arready_i    (m_axi_arready_i),
      .m_axi_arid_o       (m_axi_arid_o),
      .m_axi_araddr_o     (m_axi_araddr_o),
      .m_axi_arlen_o      (m_axi_arlen_o),
      .m_axi_arsize_o     (m_axi_arsize_o),
      .m_axi_arburst_o    (m_axi_arburst_o),
      .m_axi_arcache_o    (m_axi_arcache_o),
      .m_axi_arprot_o     (m_axi_arprot_o),
      .m_axi_rvalid_i     (m_axi_rvalid_i),
      .m_axi_rready_o     (m_axi_rready_o),
      .m_axi_rid_i        (m_axi_rid_i),
      .m_axi_rdata_i      (m_axi_rdata_i),
      .m_axi_rresp_i      (m_axi_rresp_i),
      .m_axi_rlast_i      (m_axi_rlast_i),
      .dma_host_key_strb_o (dma_host_key_strb),
      .dma_host_key_share_o(dma_host_key_share)
  );
  assign all_seq_done[UnitDma] = dma_seq_done;

  // mask generator
  logic [RandKeccakW-1:0] prng_keccak_rand;
  logic prng_keccak_valid, keccak_prng_draw, keccak_prng_want;
  logic [RandSampW-1:0] prng_samp_rand;
  logic prng_samp_valid, samp_prng_draw;
  logic [RandMulW-1:0] prng_mul_rand;
  logic prng_mul_valid, mul_prng_draw, mul_prng_want, mul_prng_boundary;
  logic [RandSampW-1:0] prng_rm_rand;
  logic prng_rm_valid;

  dpk_prng u_prng (
      .clk_i                (prng_clk),
      .rst_ni               (rst_n),
      .seq_prng_en_i        (seq_all_unit_en[UnitPrng]),
      .seq_prng_clear_i     (seq_all_clear[UnitPrng]),
      .cfg_cutoff_i         (host_prng_cfg.cutoff),
      .cfg_reseed_limit_i   (host_prng_cfg.reseed_limit),
      .entropy_valid_i      (entropy_valid_i),
      .entropy_data_i       (entropy_data_i),
      .entropy_ready_o      (entropy_ready_o),
      .seq_prng_reseed_i    (seq_prng_reseed),
      .prng_seq_ready_o     (prng_seq_ready),
      .prng_seq_err_o       (prng_seq_err),
      .prng_seq_left_o      (prng_seq_left),
      .seq_prng_boundary_i  (seq_prng_boundary),
      .mul_prng_boundary_i  (mul_prng_boundary),
      .prng_keccak_rand_o   (prng_keccak_rand),
      .prng_keccak_valid_o  (prng_keccak_valid),
      .keccak_prng_draw_i   (keccak_prng_draw),
      .keccak_prng_want_i   (keccak_prng_want),
      .prng_samp_rand_o     (prng_samp_rand),
      .prng_samp_valid_o    (prng_samp_valid),
      .samp_prng_draw_i     (samp_prng_draw || rs_prng_draw || cmp_prng_draw),
      .prng_mul_rand_o      (prng_mul_rand),
      .prng_mul_valid_o     (prng_mul_valid),
      .mul_prng_draw_i      (mul_prng_draw),
      .mul_prng_want_i      (mul_prng_want),
      .prng_rm_rand_o       (prng_rm_rand),
      .prng_rm_valid_o      (prng_rm_valid),
      .rm_prng_draw_i       (rm_prng_draw),
      .seq_prng_draw_start_i(seq_all_start[UnitPrng]),
      .seq_prng_draw_cmd_i  (seq_prng_draw_cmd),
      .prng_draw_strm0_o    (prng_draw_strm0),
      .prng_draw_strm1_o    (prng_draw_strm1),
      .draw_prng_ready_i    (draw_prng_ready)
  );
  assign all_seq_done[UnitPrng] = 1'b0;

  // masked sponge
  dpk_keccak u_keccak (
      .clk_i              (keccak_clk),
      .rst_ni             (rst_n),
      .seq_keccak_en_i    (seq_all_unit_en[UnitKeccak]),
      .seq_keccak_clear_i (seq_all_clear[UnitKeccak]),
      .seq_keccak_start_i (seq_all_start[UnitKeccak]),
      .seq_keccak_cmd_i   (seq_keccak_cmd),
      .keccak_seq_done_o  (all_seq_done[UnitKeccak]),
      .abs_strm0_i        (route_keccak_abs_strm0),
      .abs_strm1_i        (route_keccak_abs_strm1),
      .keccak_abs_ready_o (keccak_abs_ready),
      .keccak_sqz_strm0_o (keccak_sqz_strm0),
      .keccak_sqz_strm1_o (keccak_sqz_strm1),
      .sqz_ready_i        (sqz_ready),
      .prng_keccak_rand_i (prng_keccak_rand),
      .prng_keccak_valid_i(prng_keccak_valid),
      .keccak_prng_draw_o (keccak_prng_draw),
      .keccak_prng_want_o (keccak_prng_want)
  );

  // sparse-dense multiplier
  dpk_submodn_req_t mul_conv_submodn;
  logic [RandMulAuxW-1:0] mul_conv_submodn_rand;
  logic mul_conv_stall;
  dpk_submodn_rsp_t conv_mul_submodn;

  dpk_mul u_mul (
      .clk_i                  (mul_clk),
      .rst_ni                 (rst_n),
      .seq_mul_en_i           (seq_all_unit_en[UnitMul]),
      .seq_mul_clear_i        (seq_all_clear[UnitMul]),
      .seq_mul_start_i        (seq_all_start[UnitMul]),
      .seq_mul_cmd_i          (seq_mul_cmd),
      .seq_all_param_i        (seq_all_param),
      .mul_seq_done_o         (all_seq_done[UnitMul]),
      .mul_coef0_req_o        (mul_coef0_req),
      .mul_coef1_req_o        (mul_coef1_req),
      .coef0_mul_rdata_i      (coef0_rdata),
      .coef1_mul_rdata_i      (coef1_rdata),
      .mul_dense_req_o        (mul_dense_req),
      .dense_mul_rdata_i      (dense_rdata),
      .mul_acc0_rd_o          (mul_acc0_rd),
      .mul_acc0_wr_o          (mul_acc0_wr),
      .acc0_mul_rdata_i       (acc0_rdata),
      .mul_acc1_rd_o          (mul_acc1_rd),
      .mul_acc1_wr_o          (mul_acc1_wr),
      .acc1_mul_rdata_i       (acc1_rdata),
      .mul_conv_submodn_o     (mul_conv_submodn),
      .mul_conv_submodn_rand_o(mul_conv_submodn_rand),
      .mul_conv_stall_o       (mul_conv_stall),
      .conv_mul_submodn_i     (conv_mul_submodn),
      .prng_mul_rand_i        (prng_mul_rand),
      .prng_mul_valid_i       (prng_mul_valid),
      .mul_prng_draw_o        (mul_prng_draw),
      .mul_prng_want_o        (mul_prng_want),
      .mul_prng_boundary_o    (mul_prng_boundary),
      .seq_mul_lane_gate_i    (seq_mul_lane_gate)
  );

  // masking conversions
  logic samp_conv_adv;
  logic [dpk_conv_pkg::ConvRandW-1:0] samp_conv_rand;
  dpk_conv_pkg::dpk_conv_b2a_in_t samp_conv_b2a0, samp_conv_b2a1;
  dpk_conv_pkg::dpk_conv_b2a_out_t conv_samp_b2a0, conv_samp_b2a1;
  dpk_conv_pkg::dpk_conv_red_in_t samp_conv_red0, samp_conv_red1;
  dpk_conv_pkg::dpk_conv_red_out_t conv_samp_red0, conv_samp_red1;

  dpk_conv u_conv (
      .clk_i                  (conv_clk),
      .rst_ni                 (rst_n),
      .seq_conv_en_i          (seq_all_unit_en[UnitConv]),
      .seq_conv_clear_i       (seq_all_clear[UnitConv]),
      .seq_all_param_i        (seq_all_param),
      .mul_conv_submodn_i     (mul_conv_submodn),
      .mul_conv_submodn_rand_i(mul_conv_submodn_rand),
      .mul_conv_stall_i       (mul_conv_stall),
      .conv_mul_submodn_o     (conv_mul_submodn),
      .samp_conv_adv_i        (samp_conv_adv),
      .samp_conv_rand_i       (samp_conv_rand),
      .samp_conv_b2a0_i       (samp_conv_b2a0),
      .samp_conv_b2a1_i       (samp_conv_b2a1),
      .conv_samp_b2a0_o       (conv_samp_b2a0),
      .conv_samp_b2a1_o       (conv_samp_b2a1),
      .samp_conv_red0_i       (samp_conv_red0),
      .samp_conv_red1_i       (samp_conv_red1),
      .conv_samp_red0_o       (conv_samp_red0),
      .conv_samp_red1_o       (conv_samp_red1)
  );
  assign all_seq_done[UnitConv] = 1'b0;

  // samplers
  dpk_samp u_samp (
      .clk_i              (samp_clk),
      .rst_ni             (rst_n),
      .seq_samp_en_i      (seq_all_unit_en[UnitSamp]),
      .seq_samp_clear_i   (seq_all_clear[UnitSamp]),
      .seq_samp_start_i   (seq_all_start[UnitSamp]),
      .seq_samp_cmd_i     (seq_samp_cmd),
      .samp_seq_done_o    (all_seq_done[UnitSamp]),
      .seq_all_param_i    (seq_all_param),
      .keccak_samp_strm0_i(keccak_samp_strm0),
      .keccak_samp_strm1_i(keccak_samp_strm1),
      .samp_keccak_ready_o(samp_keccak_ready),
      .samp_coef0_req_o   (samp_coef0_req),
      .samp_coef1_req_o   (samp_coef1_req),
      .coef0_samp_rdata_i (coef0_rdata),
      .coef1_samp_rdata_i (coef1_rdata),
      .samp_dense_req_o   (samp_dense_req),
      .prng_samp_rand_i   (prng_samp_rand),
      .prng_samp_valid_i  (prng_samp_valid),
      .samp_prng_draw_o   (samp_prng_draw),
      .samp_conv_adv_o    (samp_conv_adv),
      .samp_conv_rand_o   (samp_conv_rand),
      .samp_conv_b2a0_o   (samp_conv_b2a0),
      .samp_conv_b2a1_o   (samp_conv_b2a1),
      .conv_samp_b2a0_i   (conv_samp_b2a0),
      .conv_samp_b2a1_i   (conv_samp_b2a1),
      .samp_conv_red0_o   (samp_conv_red0),
      .samp_conv_red1_o   (samp_conv_red1),
      .conv_samp_red0_i   (conv_samp_red0),
      .conv_samp_red1_i   (conv_samp_red1)
  );


  // reed-muller decoder and encoder
  dpk_rm u_rm (
      .clk_i          (rm_clk),
      .rst_ni         (rst_n),
      .seq_rm_en_i    (seq_all_unit_en[UnitRm]),
      .seq_rm_clear_i (seq_all_clear[UnitRm]),
      .seq_rm_start_i (seq_all_start[UnitRm]),
      .seq_rm_cmd_i   (seq_rm_cmd),
      .seq_all_param_i(seq_all_param),
      .rm_seq_done_o  (all_seq_done[UnitRm]),
      .rm_acc0_rd_o   (rm_acc0_rd),
      .rm_acc1_rd_o   (rm_acc1_rd),
      .acc0_rm_rdata_i(acc0_rdata),
      .acc1_rm_rdata_i(acc1_rdata),
      .rm_acc0_wr_o   (rm_acc0_wr),
      .rm_acc1_wr_o   (rm_acc1_wr),
      .rm_rs_sym0_o   (rm_rs_sym0),
      .rm_rs_sym1_o   (rm_rs_sym1),
      .rs_rm_ready_i  (rs_rm_ready),
      .rs_rm_sym0_i   (rs_rm_sym0),
      .rs_rm_sym1_i   (rs_rm_sym1),
      .rm_rs_ready_o  (rm_rs_ready),
      .prng_rm_rand_i (prng_rm_rand),
      .prng_rm_valid_i(prng_rm_valid),
      .rm_prng_draw_o (rm_prng_draw)
  );

  // reed-solomon decoder and encoder
  dpk_rs u_rs (
      .clk_i             (rs_clk),
      .rst_ni            (rst_n),
      .seq_rs_en_i       (seq_all_unit_en[UnitRs]),
      .seq_rs_clear_i    (seq_all_clear[UnitRs]),
      .seq_rs_start_i    (seq_all_start[UnitRs]),
      .seq_rs_cmd_i      (seq_rs_cmd),
      .seq_all_param_i   (seq_all_param),
      .rs_seq_done_o     (all_seq_done[UnitRs]),
      .rm_rs_sym0_i      (rm_rs_sym0),
      .rm_rs_sym1_i      (rm_rs_sym1),
      .rs_rm_ready_o     (rs_rm_ready),
      .rs_rm_sym0_o      (rs_rm_sym0),
      .rs_rm_sym1_o      (rs_rm_sym1),
      .rm_rs_ready_i     (rm_rs_ready),
      .scratch_rs_strm0_i(scratch_rs_strm0),
      .scratch_rs_strm1_i(scratch_rs_strm1),
      .rs_scratch_ready_o(rs_scratch_ready),
      .rs_scratch_strm0_o(rs_scratch_strm0),
      .rs_scratch_strm1_o(rs_scratch_strm1),
      .scratch_rs_ready_i(scratch_rs_ready),
      .prng_rs_rand_i    (prng_samp_rand),
      .prng_rs_valid_i   (prng_samp_valid),
      .rs_prng_draw_o    (rs_prng_draw)
  );

  // compare, key select and key port
  dpk_cmp u_cmp (
      .clk_i              (cmp_clk),
      .rst_ni             (rst_n),
      .seq_cmp_en_i       (seq_all_unit_en[UnitCmp]),
      .seq_cmp_clear_i    (seq_all_clear[UnitCmp]),
      .seq_cmp_start_i    (seq_all_start[UnitCmp]),
      .seq_cmp_cmd_i      (seq_cmp_cmd),
      .seq_all_param_i    (seq_all_param),
      .cmp_seq_done_o     (all_seq_done[UnitCmp]),
      .acc_cmp_strm0_i    (acc_cmp_strm0),
      .acc_cmp_strm1_i    (acc_cmp_strm1),
      .cmp_acc_ready_o    (cmp_acc_ready),
      .ct_cmp_strm_i      (ct_cmp_strm),
      .cmp_ct_ready_o     (cmp_ct_ready),
      .keccak_cmp_strm0_i (keccak_cmp_strm0),
      .keccak_cmp_strm1_i (keccak_cmp_strm1),
      .cmp_keccak_ready_o (cmp_keccak_ready),
      .cmp_wr_strm0_o     (cmp_wr_strm0),
      .cmp_wr_strm1_o     (cmp_wr_strm1),
      .wr_cmp_ready_i     (wr_cmp_ready),
      .scratch_cmp_strm0_i(scratch_cmp_strm0),
      .scratch_cmp_strm1_i(scratch_cmp_strm1),
      .cmp_scratch_ready_o(cmp_scratch_ready),
      .host_cmp_ctx_i     (host_seq_ctx),
      .cmp_seq_key_ok_o   (cmp_seq_key_ok),
      .key_valid_o        (key_valid_o),
      .key_ready_i        (key_ready_i),
      .key_data_o         (key_data_o),
      .key_ctx_o          (key_ctx_o),
      .key_share_o        (key_share_o),
      .prng_cmp_rand_i    (prng_samp_rand),
      .prng_cmp_valid_i   (prng_samp_valid),
      .cmp_prng_draw_o    (cmp_prng_draw)
  );

  // shared rams
  dpk_ram_1p #(
      .Depth(CoefDepth),
      .Width(CoefW)
  ) u_coef0 (
      .clk_i  (route_clk),
      .rst_ni (rst_n),
      .cs_i   (coef0_req.cs),
      .we_i   (coef0_req.we),
      .addr_i (coef0_req.addr),
      .wdata_i(coef0_req.wdata),
      .rdata_o(coef0_rdata)
  );

  dpk_ram_1p #(
      .Depth(CoefDepth),
      .Width(CoefW)
  ) u_coef1 (
      .clk_i  (route_clk),
      .rst_ni (rst_n),
      .cs_i   (coef1_req.cs),
      .we_i   (coef1_req.we),
      .addr_i (coef1_req.addr),
      .wdata_i(coef1_req.wdata),
      .rdata_o(coef1_rdata)
  );

  for (genvar lane = 0; lane < MaxLanes; lane++) begin : g_dense
    dpk_ram_1p #(
        .Depth(DenseDepth),
        .Width(WordW)
    ) u_dense (
        .clk_i  (route_clk),
        .rst_ni (rst_n),
        .cs_i   (dense_req[lane].cs),
        .we_i   (dense_req[lane].we),
        .addr_i (dense_req[lane].addr),
        .wdata_i(dense_req[lane].wdata),
        .rdata_o(dense_rdata[lane])
    );
  end

  dpk_ram_1r1w #(
      .Depth(AccDepth),
      .Width(WordW)
  ) u_acc0 (
      .clk_i    (route_clk),
      .rst_ni   (rst_n),
      .rd_cs_i  (acc0_rd.cs),
      .rd_addr_i(acc0_rd.addr),
      .rd_data_o(acc0_rdata),
      .wr_cs_i  (acc0_wr.cs),
      .wr_addr_i(acc0_wr.addr),
      .wr_data_i(acc0_wr.wdata)
  );

  dpk_ram_1r1w #(
      .Depth(AccDepth),
      .Width(WordW)
  ) u_acc1 (
      .clk_i    (route_clk),
      .rst_ni   (rst_n),
      .rd_cs_i  (acc1_rd.cs),
      .rd_addr_i(acc1_rd.addr),
      .rd_data_o(acc1_rdata),
      .wr_cs_i  (acc1_wr.cs),
      .wr_addr_i(acc1_wr.addr),
      .wr_data_i(acc1_wr.wdata)
  );

  dpk_ram_1p #(
      .Depth(ScratchDepth),
      .Width(WordW)
  ) u_scratch0 (
      .clk_i  (route_clk),
      .rst_ni (rst_n),
      .cs_i   (scratch0_req.cs),
      .we_i   (scratch0_req.we),
      .addr_i (scratch0_req.addr),
      .wdata_i(scratch0_req.wdata),
      .rdata_o(scratch0_rdata)
  );

  dpk_ram_1p #(
      .Depth(ScratchDepth),
      .Width(WordW)
  ) u_scratch1 (
      .clk_i  (route_clk),
      .rst_ni (rst_n),
      .cs_i   (scratch1_req.cs),
      .we_i   (scratch1_req.we),
      .addr_i (scratch1_req.addr),
      .wdata_i(scratch1_req.wdata),
      .rdata_o(scratch1_rdata)
  );

  dpk_ram_1p #(
      .Depth(CtDepth),
      .Width(WordW)
  ) u_ct (
      .clk_i  (route_clk),
      .rst_ni (rst_n),
      .cs_i   (ct_req.cs),
      .we_i   (ct_req.we),
      .addr_i (ct_req.addr),
      .wdata_i(ct_req.wdata),
      .rdata_o(ct_rdata)
  );

  // observed by the idle test
  always_comb begin
    ram_any_cs = coef0_req.cs | coef1_req.cs | acc0_rd.cs | acc0_wr.cs | acc1_rd.cs | acc1_wr.cs
        | scratch0_req.cs | scratch1_req.cs | ct_req.cs;
    for (int lane = 0; lane < MaxLanes; lane++) ram_any_cs |= dense_req[lane].cs;
  end

endmodule
