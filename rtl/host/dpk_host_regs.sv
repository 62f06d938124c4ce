module dpk_host_regs
  import dpk_pkg::*;
  import dpk_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                axil_regs_write_i,
    input  logic [RegAddrW-1:2] axil_regs_waddr_i,
    input  logic [RegDataW-1:0] axil_regs_wdata_i,
    input  logic [         3:0] axil_regs_wstrb_i,
    input  logic [RegAddrW-1:2] axil_regs_raddr_i,
    output logic [RegDataW-1:0] regs_axil_rdata_o,

    input logic sync_regs_alarm_i,
    input logic seq_regs_ready_i,

    input dpk_host_event_t            job_regs_event_i,
    input logic                       job_regs_busy_i,
    input logic                       job_regs_run_i,
    input logic            [CtxW-1:0] job_regs_ctx_i,

    output logic          [NumCtx-1:0] regs_job_eligible_o,
    output logic          [NumCtx-1:0] regs_job_abort_o,
    output dpk_host_ctx_t              regs_job_view_o,
    output logic                       regs_job_alarm_o,
    output logic          [NumCtx-1:0] regs_job_ka_enable_o,
    output dpk_prng_cfg_t              regs_prng_cfg_o,
    output logic                       regs_irq_o
);

  // address decode
  logic write_global, write_ctx;
  logic [CtxW-1:0] write_ctx_index, read_ctx_index;
  logic [5:0] write_block, read_block;

  assign write_block = axil_regs_waddr_i[RegAddrW-1:6];
  assign read_block = axil_regs_raddr_i[RegAddrW-1:6];
  assign write_global = axil_regs_write_i && axil_regs_waddr_i[RegAddrW-1:8] == '0;
  assign write_ctx = axil_regs_write_i && axil_regs_waddr_i[RegAddrW-1:8] != '0;
  assign write_ctx_index = CtxW'(write_block - 6'(CtxBlockFirst));
  assign read_ctx_index = CtxW'(read_block - 6'(CtxBlockFirst));

  // contexts
  dpk_host_ctx_t [NumCtx-1:0] ctx_state;
  logic [NumCtx-1:0] ctx_irq;
  logic [NumCtx-1:0][RegDataW-1:0] ctx_rdata;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    logic job_here;
    assign job_here = job_regs_event_i.ctx == CtxW'(c);

    dpk_host_ctx u_ctx (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .regs_ctx_write_i  (write_ctx && write_ctx_index == CtxW'(c)),
        .regs_ctx_woffset_i(axil_regs_waddr_i[5:2]),
        .regs_ctx_wdata_i  (axil_regs_wdata_i),
        .regs_ctx_wstrb_i  (axil_regs_wstrb_i),
        .regs_ctx_roffset_i(axil_regs_raddr_i[5:2]),
        .job_ctx_fetch_i   (job_regs_event_i.desc_fetch && job_here),
        .job_ctx_written_i (job_regs_event_i.cpl_written && job_here),
        .job_ctx_fault_i   (job_regs_event_i.ring_fault && job_here),
        .job_ctx_status_i  (job_regs_event_i.status),
        .job_ctx_running_i (job_regs_busy_i && job_regs_ctx_i == CtxW'(c)),
        .ctx_regs_state_o  (ctx_state[c]),
        .ctx_job_eligible_o(regs_job_eligible_o[c]),
        .ctx_regs_irq_o    (ctx_irq[c]),
        .ctx_regs_rdata_o  (ctx_rdata[c])
    );

    assign regs_job_abort_o[c] = ctx_state[c].abort_req;
  end

  assign regs_job_view_o = ctx_state[job_regs_ctx_i];

  // alarm state, a new alarm wins over a clear
  logic alarm_q, alarm_clear;

  assign alarm_clear = write_global && axil_regs_waddr_i[7:2] == RegAlarmClear[7:2] &&
      axil_regs_wstrb_i[0] && axil_regs_wdata_i[0] && !sync_regs_alarm_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alarm_q <= 1'b0;
    else if (sync_regs_alarm_i || alarm_clear) alarm_q <= sync_regs_alarm_i;
  end

  assign regs_job_alarm_o = alarm_q;

  // prng configuration
  logic [ 7:0] cutoff_q;
  logic [15:0] reseed_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cutoff_q <= CutoffReset;
    else if (write_global && axil_regs_waddr_i[7:2] == RegEntropyCutoff[7:2] && axil_regs_wstrb_i[0])
      cutoff_q <= axil_regs_wdata_i[7:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reseed_limit_q <= ReseedLimitReset;
    else if (write_global && axil_regs_waddr_i[7:2] == RegReseedLimit[7:2]) begin
      if (axil_regs_wstrb_i[0]) reseed_limit_q[7:0] <= axil_regs_wdata_i[7:0];
      if (axil_regs_wstrb_i[1]) reseed_limit_q[15:8] <= axil_regs_wdata_i[15:8];
    end
  end

  // the running job keeps the settings from its admission
  dpk_prng_cfg_t prng_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prng_cfg_q <= '{reseed_limit: ReseedLimitReset, cutoff: CutoffReset};
    else if (job_regs_event_i.admit)
      prng_cfg_q <= '{
          reseed_limit: reseed_limit_q,
          cutoff: (cutoff_q < CutoffMin) ? CutoffMin : cutoff_q
      };
  end

  assign regs_prng_cfg_o = prng_cfg_q;

  // known-answer control, frozen once locked until reset
  logic [NumCtx-1:0] ka_enable_q;
  logic ka_lock_q, ka_write;

  assign ka_write = write_global && axil_regs_waddr_i[7:2] == RegKaCtrl[7:2] && !ka_lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ka_enable_q <= '0;
      ka_lock_q   <= 1'b0;
    end else if (ka_write) begin
      if (axil_regs_wstrb_i[0]) ka_enable_q[7:0] <= axil_regs_wdata_i[7:0];
      if (axil_regs_wstrb_i[1]) ka_enable_q[15:8] <= axil_regs_wdata_i[15:8];
      if (axil_regs_wstrb_i[3]) ka_lock_q <= axil_regs_wdata_i[KaLockBit];
    end
  end

  assign regs_job_ka_enable_o = ka_enable_q;

  // interrupt
  logic [NumCtx:0] irq_status;
  logic irq_q;

  assign irq_status = {alarm_q, ctx_irq};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) irq_q <= 1'b0;
    else if (irq_q != (irq_status != '0)) irq_q <= irq_status != '0;
  end

  assign regs_irq_o = irq_q;

  // read data
  logic [RegDataW-1:0] global_status;

  assign global_status = {
    20'b0,
    job_regs_busy_i ? job_regs_ctx_i : 4'd0,
    4'b0,
    !seq_regs_ready_i && !job_regs_run_i,
    job_regs_busy_i,
    sync_regs_alarm_i,
    alarm_q
  };

  always_comb begin
    regs_axil_rdata_o = '0;
    if (axil_regs_raddr_i[RegAddrW-1:8] != '0) begin
      regs_axil_rdata_o = ctx_rdata[read_ctx_index];
    end else begin
      unique case (axil_regs_raddr_i[7:2])
        RegId[7:2]: regs_axil_rdata_o = BlockId;
        RegVersion[7:2]: regs_axil_rdata_o = BlockVersion;
        RegStatus[7:2]: regs_axil_rdata_o = global_status;
        RegIrqStatus[7:2]: regs_axil_rdata_o = 32'(irq_status);
        RegEntropyCutoff[7:2]: regs_axil_rdata_o = 32'(cutoff_q);
        RegReseedLimit[7:2]: regs_axil_rdata_o = 32'(reseed_limit_q);
        RegKaCtrl[7:2]: regs_axil_rdata_o = {ka_lock_q, 15'b0, ka_enable_q};
        default: regs_axil_rdata_o = '0;
      endcase
    end
  end

endmodule
