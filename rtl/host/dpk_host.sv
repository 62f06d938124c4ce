module dpk_host
  import dpk_pkg::*;
  import dpk_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic alarm_i,

    input  logic                s_axil_awvalid_i,
    output logic                s_axil_awready_o,
    input  logic [RegAddrW-1:0] s_axil_awaddr_i,
    input  logic [         2:0] s_axil_awprot_i,
    input  logic                s_axil_wvalid_i,
    output logic                s_axil_wready_o,
    input  logic [RegDataW-1:0] s_axil_wdata_i,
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
    output logic [RegDataW-1:0] s_axil_rdata_o,
    output logic [         1:0] s_axil_rresp_o,
    output logic                irq_o,

    output logic host_all_rst_n_o,
    output logic host_all_alarm_o,

    output logic               host_dma_cmd_valid_o,
    output dpk_dma_cmd_t       host_dma_cmd_o,
    input  logic               dma_host_cmd_ready_i,
    input  logic               dma_host_done_i,
    input  logic         [1:0] dma_host_err_i,
    input  dpk_strm_t          dma_host_strm_i,
    output logic               host_dma_ready_o,
    output dpk_strm_t          host_dma_strm_o,
    input  logic               dma_host_ready_i,
    output dpk_window_t        host_dma_window_o,
    output logic               host_dma_owner_o,

    output logic                   host_seq_start_o,
    output dpk_desc_t              host_seq_desc_o,
    output dpk_param_t             host_seq_param_o,
    output logic        [CtxW-1:0] host_seq_ctx_o,
    output logic                   host_seq_abort_o,
    input  logic                   seq_host_done_i,
    input  dpk_status_e            seq_host_status_i,
    input  logic                   seq_host_ready_i,

    input logic [StrbW-1:0] dma_host_key_strb_i,
    input logic             dma_host_key_share_i,
    input logic             key_host_give_i,
    input logic             key_host_share_i,

    output dpk_prng_cfg_t host_prng_cfg_o
);

  // reset and alarm synchronizers
  logic rst_sync_n, alarm_sync;

  dpk_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // the catcher's own flop runs on the port reset, so a pulse during the reset release is kept
  dpk_pulse_catch u_alarm_catch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sync_rst_ni(rst_sync_n),
      .pulse_i    (alarm_i),
      .level_o    (alarm_sync)
  );

  assign host_all_rst_n_o = rst_sync_n;
  assign host_all_alarm_o = alarm_sync;

  // protection bits and the byte offset within a register select nothing
  logic unused_axil;
  assign unused_axil = ^{s_axil_awprot_i, s_axil_arprot_i, s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // register interface
  logic axil_regs_write;
  logic [RegAddrW-1:2] axil_regs_waddr, axil_regs_raddr;
  logic [RegDataW-1:0] axil_regs_wdata, regs_axil_rdata;
  logic [3:0] axil_regs_wstrb;

  dpk_host_axil u_axil (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_awaddr_i  (s_axil_awaddr_i[RegAddrW-1:2]),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_araddr_i  (s_axil_araddr_i[RegAddrW-1:2]),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .axil_regs_write_o(axil_regs_write),
      .axil_regs_waddr_o(axil_regs_waddr),
      .axil_regs_wdata_o(axil_regs_wdata),
      .axil_regs_wstrb_o(axil_regs_wstrb),
      .axil_regs_raddr_o(axil_regs_raddr),
      .regs_axil_rdata_i(regs_axil_rdata)
  );

  // registers and contexts
  dpk_host_event_t job_regs_event;
  logic job_regs_busy, job_regs_run;
  logic [CtxW-1:0] job_regs_ctx;
  logic [NumCtx-1:0] regs_job_eligible, regs_job_abort, regs_job_ka_enable;
  dpk_host_ctx_t regs_job_view;
  logic regs_job_alarm;

  dpk_host_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .axil_regs_write_i   (axil_regs_write),
      .axil_regs_waddr_i   (axil_regs_waddr),
      .axil_regs_wdata_i   (axil_regs_wdata),
      .axil_regs_wstrb_i   (axil_regs_wstrb),
      .axil_regs_raddr_i   (axil_regs_raddr),
      .regs_axil_rdata_o   (regs_axil_rdata),
      .sync_regs_alarm_i   (alarm_sync),
      .seq_regs_ready_i    (seq_host_ready_i),
      .job_regs_event_i    (job_regs_event),
      .job_regs_busy_i     (job_regs_busy),
      .job_regs_run_i      (job_regs_run),
      .job_regs_ctx_i      (job_regs_ctx),
      .regs_job_eligible_o (regs_job_eligible),
      .regs_job_abort_o    (regs_job_abort),
      .regs_job_view_o     (regs_job_view),
      .regs_job_alarm_o    (regs_job_alarm),
      .regs_job_ka_enable_o(regs_job_ka_enable),
      .regs_prng_cfg_o     (host_prng_cfg_o),
      .regs_irq_o          (irq_o)
  );

  // job engine
  logic key_job_bad;

  dpk_host_job u_job (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .regs_job_eligible_i (regs_job_eligible),
      .regs_job_abort_i    (regs_job_abort),
      .regs_job_view_i     (regs_job_view),
      .regs_job_alarm_i    (regs_job_alarm),
      .regs_job_ka_enable_i(regs_job_ka_enable),
      .sync_job_alarm_i    (alarm_sync),
      .job_regs_event_o    (job_regs_event),
      .job_regs_busy_o     (job_regs_busy),
      .job_regs_run_o      (job_regs_run),
      .job_regs_ctx_o      (job_regs_ctx),
      .host_dma_cmd_valid_o(host_dma_cmd_valid_o),
      .host_dma_cmd_o      (host_dma_cmd_o),
      .dma_host_cmd_ready_i(dma_host_cmd_ready_i),
      .dma_host_done_i     (dma_host_done_i),
      .dma_host_err_i      (dma_host_err_i),
      .dma_host_strm_i     (dma_host_strm_i),
      .host_dma_ready_o    (host_dma_ready_o),
      .host_dma_strm_o     (host_dma_strm_o),
      .dma_host_ready_i    (dma_host_ready_i),
      .host_dma_window_o   (host_dma_window_o),
      .host_dma_owner_o    (host_dma_owner_o),
      .host_seq_start_o    (host_seq_start_o),
      .host_seq_desc_o     (host_seq_desc_o),
      .host_seq_param_o    (host_seq_param_o),
      .host_seq_ctx_o      (host_seq_ctx_o),
      .host_seq_abort_o    (host_seq_abort_o),
      .seq_host_done_i     (seq_host_done_i),
      .seq_host_status_i   (seq_host_status_i),
      .seq_host_ready_i    (seq_host_ready_i),
      .key_job_bad_i       (key_job_bad)
  );

  // key words delivered by the dma and the key port against the descriptor's request
  dpk_host_key_count u_key_count (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .job_key_start_i (host_seq_start_o),
      .job_key_desc_i  (host_seq_desc_o),
      .dma_key_strb_i  (dma_host_key_strb_i),
      .dma_key_share_i (dma_host_key_share_i),
      .port_key_give_i (key_host_give_i),
      .port_key_share_i(key_host_share_i),
      .key_job_bad_o   (key_job_bad)
  );

endmodule
