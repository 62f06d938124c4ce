module dpk_host_chk
  import dpk_pkg::*;
  import dpk_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic s_axil_awvalid_i,
    input logic s_axil_awready_o,
    input logic s_axil_wvalid_i,
    input logic s_axil_wready_o,
    input logic s_axil_bvalid_o,
    input logic s_axil_bready_i,
    input logic [1:0] s_axil_bresp_o,
    input logic s_axil_arvalid_i,
    input logic s_axil_arready_o,
    input logic s_axil_rvalid_o,
    input logic s_axil_rready_i,
    input logic [RegDataW-1:0] s_axil_rdata_o,
    input logic [1:0] s_axil_rresp_o,

    input logic                       admit_i,
    input logic          [  CtxW-1:0] admit_ctx_i,
    input logic                       fetch_i,
    input logic                       written_i,
    input logic                       fault_i,
    input logic          [  CtxW-1:0] event_ctx_i,
    input dpk_host_ctx_t [NumCtx-1:0] ctx_state_i,
    input logic                       alarm_latched_i,
    input logic                       alarm_sync_i,
    input logic                       job_idle_i,

    input logic                    host_seq_start_o,
    input dpk_desc_t               desc_i,
    input dpk_param_t              param_i,
    input logic         [CtxW-1:0] ctx_i,
    input logic                    host_seq_abort_o,
    input logic                    seq_host_done_i,
    input dpk_status_e             seq_host_status_i,
    input logic                    seq_host_ready_i,
    input logic                    cpl_valid_i,
    input logic                    cpl_last_i,
    input logic         [    15:0] cpl_index_i,
    input logic                    dma_host_ready_i,
    input logic                    cmd_valid_i,
    input logic                    owner_i,
    input dpk_strm_t               wr_strm_i,
    input logic                    job_busy_i,
    input dpk_dma_cmd_t            cmd_i,
    input logic                    cmd_ready_i,
    input logic         [    15:0] desc_slot_i,
    input logic         [    15:0] cpl_slot_i,
    input logic                    irq_i,
    input logic         [NumCtx:0] irq_status_i,

    input logic                reg_write_i,
    input logic [RegAddrW-1:2] reg_waddr_i,
    input logic [RegDataW-1:0] reg_wdata_i,
    input logic [         3:0] reg_wstrb_i,
    input logic [  NumCtx-1:0] ka_enable_i,
    input logic                ka_lock_i,
    input logic                desc_check_i,
    input logic                param_cmd_i,
    input logic                desc_cmd_i,
    input logic                rd_valid_i,
    input logic                rd_ready_i,
    input logic                dma_done_i,
    input logic [         1:0] dma_err_i,

    input logic [StrbW-1:0] key_strb_i,
    input logic             key_share_i,
    input logic             port_give_i,
    input logic             port_share_i
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // no transfer is accepted or offered in reset
  quiet_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |->
      !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o &&
      !s_axil_bvalid_o && !s_axil_rvalid_o);

  // response channels hold until taken
  bvalid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(
      s_axil_bresp_o
  ));

  rvalid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid_o && !s_axil_rready_i |=>
      s_axil_rvalid_o && $stable(
      s_axil_rdata_o
  ) && $stable(
      s_axil_rresp_o
  ));

  slverr_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid_o && s_axil_rresp_o != 2'b00 |-> s_axil_rdata_o == '0);

  // one outstanding write and one outstanding read
  int aw_open, w_open, ar_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
    end else begin
      aw_open <= aw_open + int'(s_axil_awvalid_i && s_axil_awready_o)
          - int'(s_axil_bvalid_o && s_axil_bready_i);
      w_open <= w_open + int'(s_axil_wvalid_i && s_axil_wready_o)
          - int'(s_axil_bvalid_o && s_axil_bready_i);
      ar_open <= ar_open + int'(s_axil_arvalid_i && s_axil_arready_o)
          - int'(s_axil_rvalid_o && s_axil_rready_i);
    end
  end

  outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_open <= 1 && w_open <= 1 && ar_open <= 1 && aw_open >= 0 && w_open >= 0 && ar_open >= 0);

  bresp_after_both_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid_o |-> aw_open == 1 && w_open == 1);

  rresp_after_ar_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axil_rvalid_o |-> ar_open == 1);

  // admission only of an eligible context, never during an alarm
  function automatic logic cpl_free(input logic [RingIdxW-1:0] tail,
                                    input logic [RingIdxW-1:0] size,
                                    input logic [RingIdxW-1:0] head);
    logic [RingIdxW:0] bumped;
    bumped = {1'b0, tail} + 1'b1;
    if (bumped >= {1'b0, size}) bumped = '0;
    return bumped[RingIdxW-1:0] != head;
  endfunction

  // only the ring fields of the admitted context are checked
  /* verilator lint_off UNUSEDSIGNAL */
  dpk_host_ctx_t admit_state;
  dpk_host_ctx_t [NumCtx-1:0] ring_state_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // ring registers are checked as they stood in the cycle before admission
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ring_state_q <= '0;
    else ring_state_q <= ctx_state_i;
  end

  assign admit_state = ring_state_q[admit_ctx_i];

  admit_cpl_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_i |-> cpl_free(
      admit_state.cpl_tail, admit_state.cpl_size, admit_state.cpl_head
  ) && admit_state.cpl_size >= 2);

  admit_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_i |-> ctx_state_i[admit_ctx_i].enable && !ctx_state_i[admit_ctx_i].abort_req &&
      admit_state.desc_size >= 2 &&
      admit_state.desc_head != admit_state.desc_tail);

  admit_no_alarm_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_i |-> !alarm_latched_i && !alarm_sync_i);

  // one job at a time
  logic seq_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seq_busy_q <= 1'b0;
    else if (host_seq_start_o || seq_host_done_i) seq_busy_q <= host_seq_start_o;
  end

  admit_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_i |-> job_idle_i && !seq_busy_q && seq_host_ready_i);

  start_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_seq_start_o |-> !seq_busy_q && seq_host_ready_i);

  abort_in_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_seq_abort_o |-> seq_busy_q);

  job_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_busy_q |-> $stable(
      desc_i
  ) && $stable(
      param_i
  ) && $stable(
      ctx_i
  ));

  start_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_seq_start_o |=> !host_seq_start_o);

  // the engine is used only by a job, and the write data returns to zero between words
  engine_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd_valid_i || wr_strm_i.valid) |-> owner_i);

  engine_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_busy_i |-> !owner_i);

  write_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_strm_i.valid |-> wr_strm_i == '0);

  abort_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_seq_abort_o |=> !host_seq_abort_o);

  // the interrupt output follows the interrupt status by one cycle
  irq_follow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 irq_i == ($past(irq_status_i) != '0));

  // completion records per context in fetch order
  logic [NumCtx-1:0] open_q;
  logic [NumCtx-1:0][RingIdxW-1:0] index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= '0;
      index_q <= '0;
    end else begin
      if (fetch_i) begin
        open_q[event_ctx_i]  <= 1'b1;
        index_q[event_ctx_i] <= ctx_state_i[event_ctx_i].desc_head;
      end
      if (written_i || (fault_i && open_q[event_ctx_i])) open_q[event_ctx_i] <= 1'b0;
    end
  end

  fetch_after_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_i |-> open_q == '0);

  record_for_fetch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) written_i |-> open_q[event_ctx_i]);

  record_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i && cpl_last_i && dma_host_ready_i |->
      cpl_index_i == index_q[event_ctx_i] && open_q[event_ctx_i]);

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ring
    cpl_tail_step_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        ctx_state_i[c].cpl_tail
    ) |-> $past(
        written_i
    ) && $past(
        event_ctx_i
    ) == CtxW'(c));

    desc_head_step_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        ctx_state_i[c].desc_head
    ) |-> $past(
        fetch_i
    ) && $past(
        event_ctx_i
    ) == CtxW'(c));
  end

  // ring bases of the running job, taken as the job snapshots them a cycle after admission
  logic snap_q, requested_q, fetched_q, cut_q;
  logic [AxiAddrW-1:0] desc_base_q, cpl_base_q;
  dpk_host_ctx_t job_state;
  logic record_cmd, desc_request;

  assign job_state = ctx_state_i[ctx_i];
  assign record_cmd = cmd_valid_i && cmd_ready_i && cmd_i.write;
  assign desc_request = desc_cmd_i && cmd_valid_i && cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) snap_q <= 1'b0;
    else snap_q <= admit_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_base_q <= '0;
      cpl_base_q  <= '0;
    end else if (snap_q) begin
      desc_base_q <= job_state.desc_base;
      cpl_base_q  <= job_state.cpl_base;
    end
  end

  // an abort of the job's context seen before its descriptor was requested
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= 1'b0;
      fetched_q <= 1'b0;
      cut_q <= 1'b0;
    end else if (admit_i) begin
      requested_q <= 1'b0;
      fetched_q <= 1'b0;
      cut_q <= ctx_state_i[admit_ctx_i].abort_req;
    end else begin
      if (desc_request) requested_q <= 1'b1;
      if (fetch_i) fetched_q <= 1'b1;
      if (job_busy_i && !requested_q && job_state.abort_req) cut_q <= 1'b1;
    end
  end

  // beats of the descriptor read, its bus error, and an alarm seen before the last beat
  int unsigned desc_beats_q;
  logic desc_reading, desc_err_q, alarm_short, alarm_short_q;

  assign desc_reading = requested_q && !fetched_q && job_busy_i;
  assign alarm_short  = desc_reading && alarm_sync_i && desc_beats_q < DescWords;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beats_q <= 0;
      desc_err_q <= 1'b0;
      alarm_short_q <= 1'b0;
    end else if (desc_request) begin
      desc_beats_q <= 0;
      desc_err_q <= 1'b0;
      alarm_short_q <= 1'b0;
    end else if (desc_reading) begin
      if (rd_valid_i && rd_ready_i) desc_beats_q <= desc_beats_q + 1;
      if (dma_done_i && dma_err_i != '0) desc_err_q <= 1'b1;
      if (alarm_short) alarm_short_q <= 1'b1;
    end
  end

  // a posted descriptor is requested from the head of its own ring, never after an abort, and
  // leaves the ring once all its beats are in or its read failed
  fetch_posted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_i |-> event_ctx_i == ctx_i && job_state.desc_head != job_state.desc_tail &&
      desc_slot_i == job_state.desc_head && requested_q);

  fetch_head_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_request |-> cmd_i.addr == desc_base_q + (AxiAddrW'(job_state.desc_head) << $clog2(
      DescBytes
  )));

  fetch_not_aborted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_request |-> !cut_q && !job_state.abort_req);

  fetch_whole_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_i |-> desc_beats_q >= DescWords || desc_err_q);

  fetch_after_short_alarm_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_i |-> !alarm_short && !alarm_short_q);

  // a record goes to the next slot of its own ring, which is free
  record_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_cmd |-> cpl_slot_i == job_state.cpl_tail &&
      cmd_i.addr == cpl_base_q + (AxiAddrW'(job_state.cpl_tail) << $clog2(
      CplBytes
  )));

  record_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_cmd || written_i |-> cpl_free(
      job_state.cpl_tail, job_state.cpl_size, job_state.cpl_head
  ));

  // ring indices advance by one slot at a time
  for (genvar c = 0; c < NumCtx; c++) begin : gen_step
    desc_head_next_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        ctx_state_i[c].desc_head
    ) |-> ctx_state_i[c].desc_head == ring_next(
        $past(ctx_state_i[c].desc_head), $past(ctx_state_i[c].desc_size)
    ));

    cpl_tail_next_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        ctx_state_i[c].cpl_tail
    ) |-> ctx_state_i[c].cpl_tail == ring_next(
        $past(ctx_state_i[c].cpl_tail), $past(ctx_state_i[c].cpl_size)
    ));
  end

  // KA_CTRL: the lock holds until reset and freezes the enable, and only a write while unlocked
  // changes the register, byte by byte
  logic [NumCtx-1:0] ka_enable_q;
  logic ka_lock_q, ka_write_q;
  logic [RegDataW-1:0] ka_wdata_q;
  logic [3:0] ka_wstrb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ka_enable_q <= '0;
      ka_lock_q   <= 1'b0;
      ka_write_q  <= 1'b0;
      ka_wdata_q  <= '0;
      ka_wstrb_q  <= '0;
    end else begin
      ka_enable_q <= ka_enable_i;
      ka_lock_q   <= ka_lock_i;
      ka_write_q  <= reg_write_i && reg_waddr_i == RegKaCtrl[RegAddrW-1:2];
      ka_wdata_q  <= reg_wdata_i;
      ka_wstrb_q  <= reg_wstrb_i;
    end
  end

  ka_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> ka_enable_i == '0 && !ka_lock_i);

  ka_lock_sticky_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ka_lock_q |-> ka_lock_i);

  ka_frozen_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ka_lock_q |-> ka_enable_i == ka_enable_q);

  ka_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ka_write_q && !ka_lock_q |->
      ka_enable_i[7:0] == (ka_wstrb_q[0] ? ka_wdata_q[7:0] : ka_enable_q[7:0]) &&
      ka_enable_i[15:8] == (ka_wstrb_q[1] ? ka_wdata_q[15:8] : ka_enable_q[15:8]) &&
      ka_lock_i == (ka_wstrb_q[3] ? ka_wdata_q[KaLockBit] : ka_lock_q));

  ka_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ka_write_q |-> ka_enable_i == ka_enable_q && ka_lock_i == ka_lock_q);

  // known-answer descriptors: the enable bit of the job's context as the check saw it gates the
  // parameter fetch, decapsulation is refused, and the record marks every job that got past the check
  logic ka_checked_q, supplied_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ka_checked_q <= 1'b0;
    else if (admit_i || desc_check_i) ka_checked_q <= !admit_i && ka_enable_i[ctx_i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) supplied_started_q <= 1'b0;
    else if (admit_i || host_seq_start_o) supplied_started_q <= !admit_i && desc_i.supplied;
  end

  supplied_gate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      param_cmd_i && cmd_valid_i && desc_i.supplied |->
      desc_i.opcode != OpDecaps && ka_checked_q);

  supplied_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_seq_start_o && desc_i.supplied |-> desc_i.opcode != OpDecaps && ka_checked_q);

  supplied_mark_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i && !cpl_last_i && wr_strm_i.data[CplSuppliedBit] |->
      desc_i.supplied && desc_i.opcode != OpDecaps && ka_checked_q);

  supplied_mark_started_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i && !cpl_last_i && supplied_started_q |-> wr_strm_i.data[CplSuppliedBit]);

  // key bytes and key port beats of the running job, as they stood when the sequencer ended it
  int unsigned key_bytes_q[2], port_beats_q[2];
  logic seq_ok_q, key_right_q;
  logic kem;
  dpk_status_e record_status;

  assign kem = desc_i.opcode inside {OpEncaps, OpDecaps};
  assign record_status = dpk_status_e'(wr_strm_i.data[39:32]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_bytes_q  <= '{0, 0};
      port_beats_q <= '{0, 0};
    end else if (host_seq_start_o) begin
      key_bytes_q  <= '{0, 0};
      port_beats_q <= '{0, 0};
    end else begin
      key_bytes_q[key_share_i] <= key_bytes_q[key_share_i] + $countones(key_strb_i);
      port_beats_q[port_share_i] <= port_beats_q[port_share_i] + int'(port_give_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_ok_q    <= 1'b0;
      key_right_q <= 1'b0;
    end else if (admit_i) begin
      seq_ok_q    <= 1'b0;
      key_right_q <= 1'b0;
    end else if (seq_host_done_i) begin
      seq_ok_q <= seq_host_status_i == StOk;
      key_right_q <= (key_bytes_q[0] == ((kem && desc_i.key_mem) ? KeyShareBytes : 0))
          && (key_bytes_q[1] == ((kem && desc_i.key_mem) ? KeyShareBytes : 0))
          && (port_beats_q[0] == ((kem && desc_i.key_port) ? 1 : 0))
          && (port_beats_q[1] == ((kem && desc_i.key_port) ? 1 : 0));
    end
  end

  // KEY stands only in place of OK, and exactly when the delivery differs from the descriptor
  key_after_ok_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i && !cpl_last_i && record_status == StKey |-> seq_ok_q);

  key_when_counts_differ_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i && !cpl_last_i && seq_ok_q && record_status inside {StOk, StKey} |->
      (record_status == StKey) == !key_right_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_host dpk_host_chk u_host_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .admit_i         (job_regs_event.admit),
    .admit_ctx_i     (u_job.grant),
    .fetch_i         (job_regs_event.desc_fetch),
    .written_i       (job_regs_event.cpl_written),
    .fault_i         (job_regs_event.ring_fault),
    .event_ctx_i     (job_regs_event.ctx),
    .ctx_state_i     (u_regs.ctx_state),
    .alarm_latched_i (regs_job_alarm),
    .alarm_sync_i    (alarm_sync),
    .job_idle_i      (!job_regs_busy),
    .host_seq_start_o(host_seq_start_o),
    .desc_i          (host_seq_desc_o),
    .param_i         (host_seq_param_o),
    .ctx_i           (host_seq_ctx_o),
    .host_seq_abort_o(host_seq_abort_o),
    .seq_host_done_i (seq_host_done_i),
    .seq_host_status_i(seq_host_status_i),
    .seq_host_ready_i(seq_host_ready_i),
    .cpl_valid_i     (host_dma_strm_o.valid),
    .cpl_last_i      (host_dma_strm_o.last),
    .cpl_index_i     (host_dma_strm_o.data[47:32]),
    .dma_host_ready_i(dma_host_ready_i),
    .cmd_valid_i     (host_dma_cmd_valid_o),
    .owner_i         (host_dma_owner_o),
    .wr_strm_i       (host_dma_strm_o),
    .job_busy_i      (job_regs_busy),
    .cmd_i           (host_dma_cmd_o),
    .cmd_ready_i     (dma_host_cmd_ready_i),
    .desc_slot_i     (u_job.desc_index_q),
    .cpl_slot_i      (u_job.cpl_index_q),
    .irq_i           (irq_o),
    .irq_status_i    (u_regs.irq_status),
    .reg_write_i     (axil_regs_write),
    .reg_waddr_i     (axil_regs_waddr),
    .reg_wdata_i     (axil_regs_wdata),
    .reg_wstrb_i     (axil_regs_wstrb),
    .ka_enable_i     (u_regs.ka_enable_q),
    .ka_lock_i       (u_regs.ka_lock_q),
    .desc_check_i    (u_job.state_q == dpk_host_pkg::JobDescCheck),
    .param_cmd_i     (u_job.state_q == dpk_host_pkg::JobParamCmd),
    .desc_cmd_i      (u_job.state_q == dpk_host_pkg::JobDescCmd),
    .rd_valid_i      (dma_host_strm_i.valid),
    .rd_ready_i      (host_dma_ready_o),
    .dma_done_i      (dma_host_done_i),
    .dma_err_i       (dma_host_err_i),
    .key_strb_i      (dma_host_key_strb_i),
    .key_share_i     (dma_host_key_share_i),
    .port_give_i     (key_host_give_i),
    .port_share_i    (key_host_share_i)
);

// admission and completion rules of the formal proof, as concurrent properties
module dpk_host_job_chk
  import dpk_pkg::*;
  import dpk_host_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic            [  NumCtx-1:0] regs_job_eligible_i,
    input logic            [  NumCtx-1:0] regs_job_abort_i,
    input dpk_host_event_t                job_regs_event_o,
    input logic                           job_regs_busy_o,
    input logic            [    CtxW-1:0] job_regs_ctx_o,
    input logic                           host_seq_start_o,
    input logic                           host_seq_abort_o,
    input logic            [    CtxW-1:0] grant,
    input dpk_host_job_e                  state_i,
    input dpk_desc_t                      desc_i,
    input dpk_param_t                     param_i,
    input logic            [AxiAddrW-1:0] win_base_i,
    input logic            [AxiAddrW-1:0] win_end_i,
    input logic            [         5:0] window_ok_i
);

  localparam int unsigned WaitW = CtxW + 1;

  logic [CtxW-1:0] owner_q;
  logic any_q, fetched_q, recorded_q, started_q;
  logic [NumCtx-1:0][WaitW-1:0] waited_q;

  // the job of the last admission
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
      any_q <= 1'b0;
      fetched_q <= 1'b0;
      recorded_q <= 1'b0;
      started_q <= 1'b0;
    end else if (job_regs_event_o.admit) begin
      owner_q <= grant;
      any_q <= 1'b1;
      fetched_q <= 1'b0;
      recorded_q <= 1'b0;
      started_q <= 1'b0;
    end else begin
      if (job_regs_event_o.desc_fetch) fetched_q <= 1'b1;
      if (job_regs_event_o.cpl_written || (job_regs_event_o.ring_fault && fetched_q)) begin
        recorded_q <= 1'b1;
      end
      if (host_seq_start_o) started_q <= 1'b1;
    end
  end

  // admissions of other contexts while each context is eligible
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int c = 0; c < int'(NumCtx); c++) begin
        if (!regs_job_eligible_i[c] || (job_regs_event_o.admit && grant == CtxW'(c))) begin
          waited_q[c] <= '0;
        end else if (job_regs_event_o.admit) begin
          waited_q[c] <= waited_q[c] + 1'b1;
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    admit_within_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waited_q[c] <= WaitW'(NumCtx - 1));
  end

  admit_when_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_regs_event_o.admit |-> !job_regs_busy_o && regs_job_eligible_i[grant]
          && (!any_q || !fetched_q || recorded_q));

  job_events_own_ctx_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_regs_event_o.desc_fetch || job_regs_event_o.cpl_written || job_regs_event_o.ring_fault
      |-> job_regs_busy_o && job_regs_event_o.ctx == owner_q && job_regs_ctx_o == owner_q);

  desc_taken_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_regs_event_o.desc_fetch |-> !fetched_q);

  record_written_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_regs_event_o.cpl_written |-> fetched_q && !recorded_q);

  record_before_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !job_regs_busy_o && any_q |-> !fetched_q || recorded_q);

  abort_own_ctx_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_seq_abort_o |-> regs_job_abort_i[owner_q]);

  start_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_seq_start_o |-> !started_q && fetched_q);

  // window results of the buffer check, against one compare over the whole address
  function automatic logic fits(input logic [AxiAddrW-1:0] addr, input logic [ByteLenW-1:0] bytes);
    return in_window(SlotAddrW'(addr), bytes, win_base_i, win_end_i);
  endfunction

  logic key0_fits, key1_fits, supp0_fits, supp1_fits, salt_fits;
  logic [5:0] window_expected;

  assign key0_fits = fits(desc_i.key0_addr, ByteLenW'(KeyShareBytes));
  assign key1_fits = fits(desc_i.key1_addr, ByteLenW'(KeyShareBytes));
  assign supp0_fits = fits(desc_i.dk0_addr, ByteLenW'(param_i.k));
  assign supp1_fits = fits(desc_i.dk1_addr, ByteLenW'(param_i.k));
  assign salt_fits = fits(desc_i.supp_addr, ByteLenW'(param_i.layout.salt_bytes));
  assign window_expected = {
    fits(desc_i.ek_addr, param_i.layout.ek_bytes),
    fits(desc_i.dk0_addr, param_i.layout.dk_bytes),
    fits(desc_i.dk1_addr, param_i.layout.dk_bytes),
    fits(desc_i.ct_addr, param_i.layout.ct_bytes),
    !desc_i.key_mem || (key0_fits && key1_fits),
    !desc_i.supplied || (supp0_fits && supp1_fits && salt_fits)
  };

  window_checks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == JobBufCheck |-> window_ok_i == window_expected);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_host_job dpk_host_job_chk u_host_job_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .regs_job_eligible_i(regs_job_eligible_i),
    .regs_job_abort_i   (regs_job_abort_i),
    .job_regs_event_o   (job_regs_event_o),
    .job_regs_busy_o    (job_regs_busy_o),
    .job_regs_ctx_o     (job_regs_ctx_o),
    .host_seq_start_o   (host_seq_start_o),
    .host_seq_abort_o   (host_seq_abort_o),
    .grant              (grant),
    .state_i            (state_q),
    .desc_i             (host_seq_desc_o),
    .param_i            (host_seq_param_o),
    .win_base_i         (win_base_q),
    .win_end_i          (win_end_q),
    .window_ok_i        ({ek_ok_q, dk0_ok_q, dk1_ok_q, ct_ok_q, key_ok_q, supp_ok_q})
);
