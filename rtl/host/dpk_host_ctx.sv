module dpk_host_ctx
  import dpk_pkg::*;
  import dpk_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                regs_ctx_write_i,
    input logic [         3:0] regs_ctx_woffset_i,
    input logic [RegDataW-1:0] regs_ctx_wdata_i,
    input logic [         3:0] regs_ctx_wstrb_i,
    input logic [         3:0] regs_ctx_roffset_i,

    input logic        job_ctx_fetch_i,
    input logic        job_ctx_written_i,
    input logic        job_ctx_fault_i,
    input dpk_status_e job_ctx_status_i,
    input logic        job_ctx_running_i,

    output dpk_host_ctx_t                ctx_regs_state_o,
    output logic                         ctx_job_eligible_o,
    output logic                         ctx_regs_irq_o,
    output logic          [RegDataW-1:0] ctx_regs_rdata_o
);

  logic [AxiAddrW-1:0] desc_base_q, cpl_base_q, win_base_q, win_end_q;
  logic [RingIdxW-1:0] desc_size_q, desc_tail_q, desc_head_q;
  logic [RingIdxW-1:0] cpl_size_q, cpl_tail_q, cpl_head_q;
  logic enable_q, abort_q, irq_en_q, fault_q;
  logic [7:0] last_status_q;
  logic [1:0] irq_q;
  logic [RegDataW-1:0] ctrl_value, status_value;
  logic cpl_full, pending;

  function automatic logic [RegDataW-1:0] merge(input logic [RegDataW-1:0] old_value,
                                                input logic [RegDataW-1:0] new_value,
                                                input logic [3:0] strobe);
    logic [RegDataW-1:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    return merged;
  endfunction

  assign pending = desc_head_q != desc_tail_q;
  assign cpl_full = ring_next(cpl_tail_q, cpl_size_q) == cpl_head_q;
  assign ctrl_value = {29'b0, irq_en_q, abort_q, enable_q};
  assign status_value = {16'b0, last_status_q, 4'b0, fault_q, cpl_full, pending, job_ctx_running_i};

  // register writes
  logic write_desc_base, write_desc_size, write_desc_tail, write_cpl_base;
  logic write_cpl_size, write_cpl_head, write_win_base, write_win_end, write_ctrl, write_irq;
  logic [RegDataW-1:0] wdata;
  logic [3:0] wstrb;

  assign wdata = regs_ctx_wdata_i;
  assign wstrb = regs_ctx_wstrb_i;

  // low address bits read as zero, so their written value is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RegDataW-1:0] desc_base_merged, desc_size_merged, desc_tail_merged, cpl_base_merged;
  logic [RegDataW-1:0] cpl_size_merged, cpl_head_merged, win_base_merged, win_end_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  assign desc_base_merged = merge(desc_base_q, wdata, wstrb);
  assign desc_size_merged = merge(32'(desc_size_q), wdata, wstrb);
  assign desc_tail_merged = merge(32'(desc_tail_q), wdata, wstrb);
  assign cpl_base_merged = merge(cpl_base_q, wdata, wstrb);
  assign cpl_size_merged = merge(32'(cpl_size_q), wdata, wstrb);
  assign cpl_head_merged = merge(32'(cpl_head_q), wdata, wstrb);
  assign win_base_merged = merge(win_base_q, wdata, wstrb);
  assign win_end_merged = merge(win_end_q, wdata, wstrb);
  assign write_desc_base = regs_ctx_write_i && regs_ctx_woffset_i == CtxDescBase[5:2];
  assign write_desc_size = regs_ctx_write_i && regs_ctx_woffset_i == CtxDescSize[5:2];
  assign write_desc_tail = regs_ctx_write_i && regs_ctx_woffset_i == CtxDescTail[5:2];
  assign write_cpl_base = regs_ctx_write_i && regs_ctx_woffset_i == CtxCplBase[5:2];
  assign write_cpl_size = regs_ctx_write_i && regs_ctx_woffset_i == CtxCplSize[5:2];
  assign write_cpl_head = regs_ctx_write_i && regs_ctx_woffset_i == CtxCplHead[5:2];
  assign write_win_base = regs_ctx_write_i && regs_ctx_woffset_i == CtxWinBase[5:2];
  assign write_win_end = regs_ctx_write_i && regs_ctx_woffset_i == CtxWinEnd[5:2];
  assign write_ctrl = regs_ctx_write_i && regs_ctx_woffset_i == CtxCtrl[5:2];
  assign write_irq = regs_ctx_write_i && regs_ctx_woffset_i == CtxIrq[5:2];

  // ring addresses and sizes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) desc_base_q <= '0;
    else if (write_desc_base) desc_base_q <= {desc_base_merged[AxiAddrW-1:7], 7'b0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) desc_size_q <= '0;
    else if (write_desc_size) desc_size_q <= desc_size_merged[RingIdxW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) desc_tail_q <= '0;
    else if (write_desc_tail) desc_tail_q <= desc_tail_merged[RingIdxW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) desc_head_q <= '0;
    else if (job_ctx_fetch_i) desc_head_q <= ring_next(desc_head_q, desc_size_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cpl_base_q <= '0;
    else if (write_cpl_base) cpl_base_q <= {cpl_base_merged[AxiAddrW-1:4], 4'b0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cpl_size_q <= '0;
    else if (write_cpl_size) cpl_size_q <= cpl_size_merged[RingIdxW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cpl_tail_q <= '0;
    else if (job_ctx_written_i) cpl_tail_q <= ring_next(cpl_tail_q, cpl_size_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cpl_head_q <= '0;
    else if (write_cpl_head) cpl_head_q <= cpl_head_merged[RingIdxW-1:0];
  end

  // window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) win_base_q <= '0;
    else if (write_win_base) win_base_q <= {win_base_merged[AxiAddrW-1:3], 3'b0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) win_end_q <= '0;
    else if (write_win_end) win_end_q <= {win_end_merged[AxiAddrW-1:3], 3'b0};
  end

  // control
  logic [RegDataW-1:0] ctrl_merged;
  logic abort_write, enable_d, enable_en, fault_d, fault_en;

  assign ctrl_merged = merge(ctrl_value, wdata, wstrb);
  assign abort_write = write_ctrl && wstrb[0] && wdata[CtrlAbort];

  // abort and ring fault always leave the context disabled
  always_comb begin
    enable_d  = enable_q;
    enable_en = 1'b0;
    if (job_ctx_fault_i || abort_write) begin
      enable_d  = 1'b0;
      enable_en = 1'b1;
    end else if (write_ctrl) begin
      enable_d  = ctrl_merged[CtrlEnable];
      enable_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable_q <= 1'b0;
    else if (enable_en) enable_q <= enable_d;
  end

  // the abort request is seen by the job engine for exactly one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) abort_q <= 1'b0;
    else if (abort_write || abort_q) abort_q <= abort_write;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) irq_en_q <= 1'b0;
    else if (write_ctrl) irq_en_q <= ctrl_merged[CtrlIrqEn];
  end

  // ring fault stays visible until the context is enabled again
  always_comb begin
    fault_d  = fault_q;
    fault_en = 1'b0;
    if (job_ctx_fault_i) begin
      fault_d  = 1'b1;
      fault_en = 1'b1;
    end else if (write_ctrl && !abort_write && ctrl_merged[CtrlEnable]) begin
      fault_d  = 1'b0;
      fault_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fault_q <= 1'b0;
    else if (fault_en) fault_q <= fault_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_status_q <= '0;
    else if (job_ctx_written_i) last_status_q <= job_ctx_status_i;
  end

  // interrupt bits, a set wins over a clear in the same cycle
  logic [1:0] irq_set, irq_clear;

  assign irq_set   = {job_ctx_fault_i, job_ctx_written_i};
  assign irq_clear = (write_irq && wstrb[0]) ? wdata[1:0] : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) irq_q <= '0;
    else if ((irq_set | irq_clear) != '0) irq_q <= (irq_q & ~irq_clear) | irq_set;
  end

  // outputs
  assign ctx_regs_state_o = '{
          desc_base: desc_base_q,
          desc_size: desc_size_q,
          desc_tail: desc_tail_q,
          desc_head: desc_head_q,
          cpl_base: cpl_base_q,
          cpl_size: cpl_size_q,
          cpl_tail: cpl_tail_q,
          cpl_head: cpl_head_q,
          win_base: win_base_q,
          win_end: win_end_q,
          enable: enable_q,
          abort_req: abort_q,
          irq_en: irq_en_q,
          fault: fault_q,
          last_status: last_status_q,
          irq: irq_q
      };
  assign ctx_regs_irq_o = (irq_q != '0) && irq_en_q;

  // ring readiness is registered to keep the ring compares off the arbiter path. enable is used
  // directly and an abort clears it on the same edge, so an abort never meets a stale grant.
  logic rings_ready_q, rings_ready_d;

  assign rings_ready_d = pending && (desc_size_q >= 16'd2) && (cpl_size_q >= 16'd2) && !cpl_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rings_ready_q <= 1'b0;
    else if (rings_ready_q != rings_ready_d) rings_ready_q <= rings_ready_d;
  end

  assign ctx_job_eligible_o = enable_q && rings_ready_q;

  // read data
  always_comb begin
    unique case (regs_ctx_roffset_i)
      CtxDescBase[5:2]: ctx_regs_rdata_o = desc_base_q;
      CtxDescSize[5:2]: ctx_regs_rdata_o = 32'(desc_size_q);
      CtxDescTail[5:2]: ctx_regs_rdata_o = 32'(desc_tail_q);
      CtxDescHead[5:2]: ctx_regs_rdata_o = 32'(desc_head_q);
      CtxCplBase[5:2]: ctx_regs_rdata_o = cpl_base_q;
      CtxCplSize[5:2]: ctx_regs_rdata_o = 32'(cpl_size_q);
      CtxCplTail[5:2]: ctx_regs_rdata_o = 32'(cpl_tail_q);
      CtxCplHead[5:2]: ctx_regs_rdata_o = 32'(cpl_head_q);
      CtxWinBase[5:2]: ctx_regs_rdata_o = win_base_q;
      CtxWinEnd[5:2]: ctx_regs_rdata_o = win_end_q;
      CtxCtrl[5:2]: ctx_regs_rdata_o = ctrl_value;
      CtxStatus[5:2]: ctx_regs_rdata_o = status_value;
      CtxIrq[5:2]: ctx_regs_rdata_o = 32'(irq_q);
      default: ctx_regs_rdata_o = '0;
    endcase
  end

endmodule
