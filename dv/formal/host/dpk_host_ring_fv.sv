module dpk_host_ring_fv
  import dpk_pkg::*;
  import dpk_host_pkg::*;
#(
    // largest ring size firmware writes. The rings task sets 8, because at the shipped limit the
    // induction takes about seven minutes, over the budget of a task.
    parameter int unsigned RingLimit = (1 << RingIdxW) - 1,
    parameter bit          Guided    = 1'b0
) (
    input logic                       clk_i,
    input logic                       write_in,
    input logic        [RegAddrW-1:2] waddr_in,
    input logic        [RegDataW-1:0] wdata_in,
    input logic        [         3:0] wstrb_in,
    input logic        [RegAddrW-1:2] raddr_in,
    input logic                       alarm_in,
    input logic                       cmd_ready_in,
    input logic                       dma_done_in,
    input logic        [         1:0] dma_err_in,
    input dpk_strm_t                  dma_strm_in,
    input logic                       dma_ready_in,
    input logic                       seq_done_in,
    input dpk_status_e                seq_status_in,
    input logic                       seq_ready_in,
    input logic                       key_bad_in,
    input logic        [    CtxW-1:0] watch_in,
    input logic        [RingIdxW-1:0] desc_slot_in,
    input logic        [RingIdxW-1:0] cpl_slot_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  // register file with its contexts, and the job engine
  dpk_host_event_t event_now;
  logic busy, run, cmd_valid, dma_ready, owner, seq_start, seq_abort, regs_alarm, irq;
  logic [NumCtx-1:0] eligible, abort, ka_enable;
  logic [CtxW-1:0] job_ctx, seq_ctx;
  logic [RegDataW-1:0] rdata;
  dpk_host_ctx_t view;
  dpk_prng_cfg_t prng_cfg;
  dpk_dma_cmd_t cmd;
  dpk_strm_t cpl_strm;
  dpk_window_t window;
  dpk_desc_t desc;
  dpk_param_t param;

  dpk_host_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .axil_regs_write_i   (write_in),
      .axil_regs_waddr_i   (waddr_in),
      .axil_regs_wdata_i   (wdata_in),
      .axil_regs_wstrb_i   (wstrb_in),
      .axil_regs_raddr_i   (raddr_in),
      .regs_axil_rdata_o   (rdata),
      .sync_regs_alarm_i   (alarm_in),
      .seq_regs_ready_i    (seq_ready_in),
      .job_regs_event_i    (event_now),
      .job_regs_busy_i     (busy),
      .job_regs_run_i      (run),
      .job_regs_ctx_i      (job_ctx),
      .regs_job_eligible_o (eligible),
      .regs_job_abort_o    (abort),
      .regs_job_view_o     (view),
      .regs_job_alarm_o    (regs_alarm),
      .regs_job_ka_enable_o(ka_enable),
      .regs_prng_cfg_o     (prng_cfg),
      .regs_irq_o          (irq)
  );

  dpk_host_job u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .regs_job_eligible_i (eligible),
      .regs_job_abort_i    (abort),
      .regs_job_view_i     (view),
      .regs_job_alarm_i    (regs_alarm),
      .regs_job_ka_enable_i(ka_enable),
      .sync_job_alarm_i    (alarm_in),
      .job_regs_event_o    (event_now),
      .job_regs_busy_o     (busy),
      .job_regs_run_o      (run),
      .job_regs_ctx_o      (job_ctx),
      .host_dma_cmd_valid_o(cmd_valid),
      .host_dma_cmd_o      (cmd),
      .dma_host_cmd_ready_i(cmd_ready_in),
      .dma_host_done_i     (dma_done_in),
      .dma_host_err_i      (dma_err_in),
      .dma_host_strm_i     (dma_strm_in),
      .host_dma_ready_o    (dma_ready),
      .host_dma_strm_o     (cpl_strm),
      .dma_host_ready_i    (dma_ready_in),
      .host_dma_window_o   (window),
      .host_dma_owner_o    (owner),
      .host_seq_start_o    (seq_start),
      .host_seq_desc_o     (desc),
      .host_seq_param_o    (param),
      .host_seq_ctx_o      (seq_ctx),
      .host_seq_abort_o    (seq_abort),
      .seq_host_done_i     (seq_done_in),
      .seq_host_status_i   (seq_status_in),
      .seq_host_ready_i    (seq_ready_in),
      .key_job_bad_i       (key_bad_in)
  );

  // slot s lies in [first, stop) going round the ring
  function automatic logic ring_has(input logic [RingIdxW-1:0] slot,
                                    input logic [RingIdxW-1:0] first,
                                    input logic [RingIdxW-1:0] stop);
    return (first <= stop) ? (slot >= first && slot < stop) : (slot >= first || slot < stop);
  endfunction

  function automatic logic [RingIdxW-1:0] merge_index(input logic [RingIdxW-1:0] old_value,
                                                      input logic [RegDataW-1:0] new_value,
                                                      input logic [3:0] strobe);
    return {
      strobe[1] ? new_value[15:8] : old_value[15:8], strobe[0] ? new_value[7:0] : old_value[7:0]
    };
  endfunction

  // one watched context with one watched descriptor slot and one watched record slot
  logic [CtxW-1:0] watch_q;
  logic [RingIdxW-1:0] desc_watch_q, cpl_watch_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q <= watch_in;
      desc_watch_q <= desc_slot_in;
      cpl_watch_q <= cpl_slot_in;
    end
  end

  dpk_host_ctx_t ring;
  logic [RingIdxW-1:0] desc_head, desc_tail, desc_size, cpl_head, cpl_tail, cpl_size;
  logic mine, write_mine, admit_mine, request_mine, fetch_mine, written_mine, fault_mine;
  logic cpl_cmd_mine;
  logic [3:0] woffset;

  assign ring = u_regs.ctx_state[watch_q];
  assign desc_head = ring.desc_head;
  assign desc_tail = ring.desc_tail;
  assign desc_size = ring.desc_size;
  assign cpl_head = ring.cpl_head;
  assign cpl_tail = ring.cpl_tail;
  assign cpl_size = ring.cpl_size;
  assign mine = busy && u_dut.ctx_q == watch_q;
  assign woffset = waddr_in[5:2];
  assign write_mine = write_in && waddr_in[RegAddrW-1:8] != '0 &&
      CtxW'(waddr_in[RegAddrW-1:6] - 6'(CtxBlockFirst)) == watch_q;
  assign admit_mine = event_now.admit && u_dut.grant == watch_q;
  assign request_mine = mine && u_dut.state_q == JobDescCmd && cmd_valid && cmd_ready_in;
  assign fetch_mine = event_now.desc_fetch && event_now.ctx == watch_q;
  assign written_mine = event_now.cpl_written && event_now.ctx == watch_q;
  assign fault_mine = event_now.ring_fault && event_now.ctx == watch_q;
  assign cpl_cmd_mine = mine && u_dut.state_q == JobCplCmd && cmd_valid && cmd_ready_in;

  // firmware of the watched context as the register description asks
  logic [RingIdxW-1:0] tail_new, head_new, size_new;
  logic geometry_free;

  assign tail_new = merge_index(desc_tail, wdata_in, wstrb_in);
  assign head_new = merge_index(cpl_head, wdata_in, wstrb_in);
  assign size_new = merge_index(
      woffset == CtxDescSize[5:2] ? desc_size : cpl_size, wdata_in, wstrb_in
  );
  assign geometry_free = !ring.enable && !mine && desc_head == desc_tail && cpl_head == cpl_tail;

  always @(posedge clk_i) begin
    if (write_in) assume (reg_mapped(waddr_in));
    if (rst_ni && write_mine) begin
      if (woffset == CtxDescSize[5:2] || woffset == CtxCplSize[5:2]) begin
        assume (32'(size_new) <= RingLimit);
      end
      if (woffset == CtxDescSize[5:2]) begin
        assume (geometry_free && (size_new > desc_head || size_new == '0 && desc_head == '0));
      end
      if (woffset == CtxCplSize[5:2]) begin
        assume (geometry_free && (size_new > cpl_tail || size_new == '0 && cpl_tail == '0));
      end
      if (woffset == CtxDescTail[5:2]) begin
        assume (tail_new < desc_size);
        assume (tail_new == desc_tail || desc_head == desc_tail || ring_has(
            tail_new, desc_tail, desc_head
        ));
      end
      if (woffset == CtxCplHead[5:2]) begin
        assume (head_new < cpl_size);
        assume (head_new == cpl_tail || ring_has(head_new, cpl_head, cpl_tail));
      end
    end
  end

  // the cover task writes only the watched context and returns no read data, so a job goes from
  // its fetch to its record on a bus error. This keeps the covers within reach of the solver.
  always @(posedge clk_i) begin
    if (Guided) begin
      if (write_in) assume (write_mine && wstrb_in == 4'hF);
      assume (!alarm_in && seq_ready_in && cmd_ready_in && dma_ready_in);
      assume (!dma_strm_in.valid && !seq_done_in);
    end
  end

  // the watched descriptor is posted by a doorbell and taken by its fetch
  logic posted_q, posting;

  assign posting = write_mine && woffset == CtxDescTail[5:2] && desc_watch_q < desc_size &&
      ring_has(
      desc_watch_q, desc_tail, tail_new
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) posted_q <= 1'b0;
    else if (posting || (fetch_mine && desc_head == desc_watch_q)) posted_q <= posting;
  end

  // the watched record is written by a job and consumed by a CPL_HEAD write
  logic unread_q, consuming, landing;

  assign consuming = write_mine && woffset == CtxCplHead[5:2] && ring_has(
      cpl_watch_q, cpl_head, head_new
  );
  assign landing = written_mine && cpl_tail == cpl_watch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) unread_q <= 1'b0;
    else if (landing || consuming) unread_q <= landing;
  end

  // the job of the watched context: ring bases at admission, its request and fetch, its record and
  // its aborts
  logic snap_q, requested_q, fetched_q, recorded_q, cut_q, any_q;
  logic [AxiAddrW-1:0] desc_base_q, cpl_base_q;
  logic [RingIdxW-1:0] fetched_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) snap_q <= 1'b0;
    else if (snap_q != admit_mine) snap_q <= admit_mine;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_base_q <= '0;
      cpl_base_q  <= '0;
    end else if (snap_q) begin
      desc_base_q <= ring.desc_base;
      cpl_base_q  <= ring.cpl_base;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_q <= 1'b0;
      requested_q <= 1'b0;
      fetched_q <= 1'b0;
      recorded_q <= 1'b0;
      cut_q <= 1'b0;
      fetched_index_q <= '0;
    end else if (admit_mine) begin
      any_q <= 1'b1;
      requested_q <= 1'b0;
      fetched_q <= 1'b0;
      recorded_q <= 1'b0;
      cut_q <= abort[watch_q];
    end else begin
      if (request_mine) requested_q <= 1'b1;
      if (fetch_mine) begin
        fetched_q <= 1'b1;
        fetched_index_q <= desc_head;
      end
      if (written_mine || (fault_mine && fetched_q)) recorded_q <= 1'b1;
      if (mine && !requested_q && abort[watch_q]) cut_q <= 1'b1;
    end
  end

  // ring registers as they stood a cycle earlier
  logic [RingIdxW-1:0] desc_head_last_q, desc_size_last_q, cpl_tail_last_q, cpl_size_last_q;
  logic fetch_mine_q, written_mine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_head_last_q <= '0;
      desc_size_last_q <= '0;
      cpl_tail_last_q <= '0;
      cpl_size_last_q <= '0;
      fetch_mine_q <= 1'b0;
      written_mine_q <= 1'b0;
    end else begin
      desc_head_last_q <= desc_head;
      desc_size_last_q <= desc_size;
      cpl_tail_last_q <= cpl_tail;
      cpl_size_last_q <= cpl_size;
      fetch_mine_q <= fetch_mine;
      written_mine_q <= written_mine;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // each posted descriptor is requested from the head of its own ring and taken once, and
      // stays there until then
      if (request_mine) begin
        assert (desc_head != desc_tail);
        assert (cmd.addr == desc_base_q + (AxiAddrW'(desc_head) << $clog2(DescBytes)));
      end
      if (fetch_mine) begin
        assert (mine && requested_q && desc_head != desc_tail);
        assert (desc_head != desc_watch_q || posted_q);
        assert (u_dut.desc_index_q == desc_head);
      end
      if (posted_q) begin
        assert (desc_watch_q < desc_size);
        assert (ring_has(desc_watch_q, desc_head, desc_tail));
      end
      if (desc_head != desc_head_last_q) begin
        assert (fetch_mine_q && desc_head == ring_next(desc_head_last_q, desc_size_last_q));
      end

      // an abort of the context before the request leaves the descriptor in the ring
      if (request_mine) assert (!cut_q && !abort[watch_q]);

      // each fetched descriptor gets one record, at the next slot of its own completion ring
      if (written_mine) assert (mine && fetched_q && !recorded_q);
      if (!mine && any_q) assert (!fetched_q || recorded_q);
      if (cpl_cmd_mine) begin
        assert (fetched_q && !recorded_q);
        assert (u_dut.cpl_index_q == cpl_tail);
        assert (cmd.addr == cpl_base_q + (AxiAddrW'(cpl_tail) << $clog2(CplBytes)));
        assert (cpl_tail != cpl_watch_q || !unread_q);
      end
      if (written_mine) begin
        assert (cpl_tail != cpl_watch_q || !unread_q);
        assert (ring_next(cpl_tail, cpl_size) != cpl_head);
      end
      if (mine && cpl_strm.valid && cpl_strm.last) assert (cpl_strm.data[47:32] == fetched_index_q);
      if (cpl_tail != cpl_tail_last_q) begin
        assert (written_mine_q && cpl_tail == ring_next(cpl_tail_last_q, cpl_size_last_q));
      end
    end
  end

  // step-by-step form, which makes the rules inductive
  logic snapped;

  assign snapped = mine && u_dut.state_q != JobSnap;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (posted_q == (desc_watch_q < desc_size && ring_has(
          desc_watch_q, desc_head, desc_tail
      )));
      assert (unread_q == (cpl_watch_q < cpl_size && ring_has(cpl_watch_q, cpl_head, cpl_tail)));
      assert (32'(desc_size) <= RingLimit && 32'(cpl_size) <= RingLimit);
      if (desc_size == '0)
        assert (desc_head == '0 && desc_tail == '0);
        else assert (desc_head < desc_size && desc_tail < desc_size);
      if (cpl_size == '0)
        assert (cpl_head == '0 && cpl_tail == '0);
        else assert (cpl_head < cpl_size && cpl_tail < cpl_size);
      if (snap_q) assert (mine && u_dut.state_q == JobSnap);
      if (mine && u_dut.state_q == JobSnap) assert (snap_q);
      if (abort[watch_q]) assert (!ring.enable);
      if (u_dut.state_q == JobIdle && eligible[watch_q]) begin
        assert (desc_head != desc_tail && ring_next(cpl_tail, cpl_size) != cpl_head);
        assert (desc_size >= 16'd2 && cpl_size >= 16'd2);
      end
      if (mine && !fetched_q) assert (desc_head != desc_tail);
      if (mine && !recorded_q) assert (ring_next(cpl_tail, cpl_size) != cpl_head);
      if (mine) assert (desc_size >= 16'd2 && cpl_size >= 16'd2);
      if (mine && cut_q && !requested_q) assert (u_dut.abort_seen_q);
      if (mine && (u_dut.state_q == JobSnap || u_dut.state_q == JobSlot || u_dut.state_q == JobRing
                   || u_dut.state_q == JobDescCmd)) begin
        assert (!requested_q && !fetched_q && !recorded_q);
      end
      if (mine && u_dut.state_q == JobDescRead) assert (requested_q && !fetched_q && !recorded_q);
      if (mine && (u_dut.state_q == JobDescCheck
                   || u_dut.state_q == JobParamCmd || u_dut.state_q == JobParamRead
                   || u_dut.state_q == JobParamCheck || u_dut.state_q == JobBufCheck
                   || u_dut.state_q == JobStart || u_dut.state_q == JobRun
                   || u_dut.state_q == JobCplWait || u_dut.state_q == JobCplCmd
                   || u_dut.state_q == JobCplData || u_dut.state_q == JobCplDone)) begin
        assert (fetched_q && !recorded_q);
      end
      assert (u_dut.state_q <= JobSettle);
      if (mine) assert (any_q);
      if (mine && u_dut.state_q == JobSettle) assert (!fetched_q || recorded_q);
      if (snapped) begin
        assert (u_dut.cpl_base_q == cpl_base_q);
        if (!recorded_q) assert (u_dut.cpl_index_q == cpl_tail);
        assert (u_dut.desc_base_q == desc_base_q);
        if (u_dut.state_q != JobSlot && u_dut.state_q != JobSettle) begin
          assert (u_dut.desc_slot_q == SlotAddrW'(desc_base_q)
                  + (SlotAddrW'(u_dut.desc_index_q) << $clog2(
              DescBytes
          )));
          assert (u_dut.cpl_slot_q == SlotAddrW'(cpl_base_q)
                  + (SlotAddrW'(u_dut.cpl_index_q) << $clog2(
              CplBytes
          )));
        end
        if (!fetched_q) assert (u_dut.desc_index_q == desc_head);
        if (fetched_q) begin
          assert (u_dut.desc_index_q == fetched_index_q);
          assert (desc_head == ring_next(fetched_index_q, desc_size));
        end
      end
    end
  end

  // KA_CTRL changes only by a write while unlocked, byte by byte, and the lock holds until reset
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
      ka_enable_q <= ka_enable;
      ka_lock_q   <= u_regs.ka_lock_q;
      ka_write_q  <= write_in && waddr_in == RegKaCtrl[RegAddrW-1:2];
      ka_wdata_q  <= wdata_in;
      ka_wstrb_q  <= wstrb_in;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (ka_lock_q) assert (u_regs.ka_lock_q && ka_enable == ka_enable_q);
      if (!ka_write_q) assert (u_regs.ka_lock_q == ka_lock_q && ka_enable == ka_enable_q);
      if (ka_write_q && !ka_lock_q) begin
        assert (ka_enable[7:0] == (ka_wstrb_q[0] ? ka_wdata_q[7:0] : ka_enable_q[7:0]));
        assert (ka_enable[15:8] == (ka_wstrb_q[1] ? ka_wdata_q[15:8] : ka_enable_q[15:8]));
        assert (u_regs.ka_lock_q == (ka_wstrb_q[3] ? ka_wdata_q[KaLockBit] : ka_lock_q));
      end
      if (raddr_in == RegKaCtrl[RegAddrW-1:2]) begin
        assert (rdata == {u_regs.ka_lock_q, 15'b0, ka_enable});
      end
    end
  end

  // a posted descriptor fetched and its record written to the watched slot, which fills the ring.
  // The record consumed, and a job cut by an abort before its fetch.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (fetch_mine && desc_head == desc_watch_q && posted_q);
      cover (landing && ring_next(ring_next(cpl_tail, cpl_size), cpl_size) == cpl_head);
      cover (consuming && unread_q);
      cover (!mine && any_q && cut_q && posted_q);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{irq, prng_cfg, run, dma_ready, owner, seq_start, seq_abort,
                            seq_ctx, job_ctx, window, desc, param};

endmodule
