module dpk_host_fv
  import dpk_pkg::*;
  import dpk_host_pkg::*;
(
    input logic                       clk_i,
    input logic          [NumCtx-1:0] eligible_in,
    input logic          [NumCtx-1:0] abort_in,
    input dpk_host_ctx_t              view_in,
    input logic                       regs_alarm_in,
    input logic                       sync_alarm_in,
    input logic          [NumCtx-1:0] ka_enable_in,
    input logic                       cmd_ready_in,
    input logic                       dma_done_in,
    input logic          [       1:0] dma_err_in,
    input dpk_strm_t                  dma_strm_in,
    input logic                       dma_ready_in,
    input logic                       seq_done_in,
    input dpk_status_e                seq_status_in,
    input logic                       seq_ready_in,
    input logic                       key_bad_in,
    input logic          [  CtxW-1:0] watch_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  dpk_host_event_t event_now;
  logic busy, run, cmd_valid, dma_ready, owner, seq_start, seq_abort;
  logic [CtxW-1:0] job_ctx, seq_ctx;
  dpk_dma_cmd_t cmd;
  dpk_strm_t cpl_strm;
  dpk_window_t window;
  dpk_desc_t desc;
  dpk_param_t param;

  dpk_host_job u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .regs_job_eligible_i (eligible_in),
      .regs_job_abort_i    (abort_in),
      .regs_job_view_i     (view_in),
      .regs_job_alarm_i    (regs_alarm_in),
      .regs_job_ka_enable_i(ka_enable_in),
      .sync_job_alarm_i    (sync_alarm_in),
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

  // one watched context, fixed for the whole run
  logic [CtxW-1:0] watch_q;

  always @(posedge clk_i) begin
    if (!rst_ni) watch_q <= watch_in;
  end

  // the job of the last admission: its context, its fetch, its record and the aborts it saw
  logic [CtxW-1:0] owner_q;
  logic any_q, fetched_q, recorded_q, aborted_q, started_q, cpl_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
      any_q <= 1'b0;
      fetched_q <= 1'b0;
      recorded_q <= 1'b0;
      aborted_q <= 1'b0;
      started_q <= 1'b0;
    end else if (event_now.admit) begin
      owner_q <= u_dut.grant;
      any_q <= 1'b1;
      fetched_q <= 1'b0;
      recorded_q <= 1'b0;
      aborted_q <= 1'b0;
      started_q <= 1'b0;
    end else begin
      if (event_now.desc_fetch) fetched_q <= 1'b1;
      if (event_now.cpl_written || (event_now.ring_fault && fetched_q)) recorded_q <= 1'b1;
      if (busy && abort_in[owner_q]) aborted_q <= 1'b1;
      if (seq_start) started_q <= 1'b1;
    end
  end

  // admissions of other contexts while the watched one is eligible
  localparam int unsigned WaitW = CtxW + 1;
  logic [WaitW-1:0] waited_q;
  logic [ CtxW-1:0] ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else if (!eligible_in[watch_q] || (event_now.admit && u_dut.grant == watch_q)) begin
      waited_q <= '0;
    end else if (event_now.admit) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // contexts strictly between the last admitted one and the watched one, in round-robin order
  assign ahead = watch_q - u_dut.ctx_q - 1'b1;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // an eligible context is admitted within 15 admissions of the others
      assert (waited_q <= WaitW'(NumCtx - 1));
      if (eligible_in[watch_q]) assert (waited_q + WaitW'(ahead) <= WaitW'(NumCtx - 1));

      // one job at a time, and events carry the context of the job
      if (event_now.admit) begin
        assert (!busy && eligible_in[u_dut.grant]);
        assert (!any_q || !fetched_q || recorded_q);
      end
      if (busy) assert (job_ctx == owner_q && seq_ctx == owner_q && any_q);
      if (event_now.desc_fetch || event_now.cpl_written || event_now.ring_fault) begin
        assert (busy && event_now.ctx == owner_q);
      end

      // each descriptor is taken once, and each taken one gets exactly one record
      if (event_now.desc_fetch) assert (!fetched_q);
      if (event_now.cpl_written) assert (fetched_q && !recorded_q);
      if (event_now.ring_fault && fetched_q) assert (!recorded_q);
      if (!busy && any_q) assert (!fetched_q || recorded_q);

      // an abort reaches only the job of its own context
      if (seq_abort) assert (abort_in[owner_q]);
      if (seq_start) assert (!started_q && fetched_q);
    end
  end

  // step-by-step form, which makes the rules inductive
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (busy) assert (u_dut.ctx_q == owner_q);
      if (!any_q) assert (!busy && u_dut.ctx_q == CtxW'(NumCtx - 1) && !fetched_q && !recorded_q);
      if (u_dut.state_q == JobSnap || u_dut.state_q == JobSlot || u_dut.state_q == JobRing
          || u_dut.state_q == JobDescCmd || u_dut.state_q == JobDescRead) begin
        assert (!fetched_q && !recorded_q && !started_q);
      end
      if (u_dut.state_q == JobDescCheck || u_dut.state_q == JobParamCmd || u_dut.state_q == JobParamRead
          || u_dut.state_q == JobParamCheck || u_dut.state_q == JobBufCheck
          || u_dut.state_q == JobStart || u_dut.state_q == JobRun
          || u_dut.state_q == JobCplWait || u_dut.state_q == JobCplCmd
          || u_dut.state_q == JobCplData || u_dut.state_q == JobCplDone) begin
        assert (fetched_q && !recorded_q);
      end
      if (u_dut.state_q != JobIdle && u_dut.state_q != JobStart && u_dut.state_q != JobRun && u_dut.state_q != JobCplWait
          && u_dut.state_q != JobCplCmd && u_dut.state_q != JobCplData
          && u_dut.state_q != JobCplDone && u_dut.state_q != JobSettle) begin
        assert (!started_q);
      end
      if (u_dut.state_q == JobStart) assert (!started_q);
      if (u_dut.abort_seen_q && busy) assert (aborted_q);
    end
  end

  // the engine answers only an accepted command, with data and then one done
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= 1'b0;
    else if ((cmd_valid && cmd_ready_in) || dma_done_in) open_q <= cmd_valid && cmd_ready_in;
  end

  always @(posedge clk_i) begin
    if (dma_done_in || dma_strm_in.valid) assume (open_q);
  end

  // beats of the descriptor read up to the 16 the host takes, its bus error, and an alarm seen
  // before the last beat
  logic desc_request, desc_reading, desc_err_q, alarm_short, alarm_short_q;
  logic [WordCountBits-1:0] desc_beats_q;

  assign desc_request = u_dut.state_q == JobDescCmd && cmd_valid && cmd_ready_in;
  assign desc_reading = u_dut.state_q == JobDescRead;
  assign alarm_short = desc_reading && (sync_alarm_in || u_dut.alarm_seen_q) &&
      desc_beats_q != WordCountBits'(DescWords);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beats_q <= '0;
      desc_err_q <= 1'b0;
      alarm_short_q <= 1'b0;
    end else if (desc_request) begin
      desc_beats_q <= '0;
      desc_err_q <= 1'b0;
      alarm_short_q <= 1'b0;
    end else if (desc_reading) begin
      if (dma_strm_in.valid && dma_ready && desc_beats_q != WordCountBits'(DescWords)) begin
        desc_beats_q <= desc_beats_q + 1'b1;
      end
      if (dma_done_in && dma_err_in != '0) desc_err_q <= 1'b1;
      if (alarm_short) alarm_short_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // a descriptor leaves its ring only with all its beats in or a failed read, and never after
      // an alarm that came before its last beat
      if (event_now.desc_fetch) begin
        assert (desc_beats_q == WordCountBits'(DescWords) || desc_err_q);
        assert (!alarm_short && !alarm_short_q);
      end

      // step-by-step form
      if (desc_reading) begin
        assert (desc_beats_q == u_dut.words_q);
        assert (desc_err_q == (u_dut.done_q && u_dut.err_q != '0));
        assert (alarm_short_q == 1'b0);
      end
    end
  end

  // the known-answer enable of the job's context as the descriptor check saw it
  logic ka_checked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ka_checked_q <= 1'b0;
    else if (event_now.admit || u_dut.state_q == JobDescCheck)
      ka_checked_q <= !event_now.admit && ka_enable_in[u_dut.ctx_q];
  end

  logic supplied_ok, head_word, desc_word_held, checked, past_params;

  assign supplied_ok = desc.supplied && desc.opcode != OpDecaps && ka_checked_q;
  assign head_word = cpl_strm.valid && !cpl_strm.last;
  assign desc_word_held = u_dut.word_valid_q && u_dut.word_desc_q;
  assign checked = u_dut.state_q == JobParamCmd || u_dut.state_q == JobParamRead;
  assign past_params = u_dut.state_q == JobParamCheck || u_dut.state_q == JobBufCheck
      || u_dut.state_q == JobStart || u_dut.state_q == JobRun;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // a supplied descriptor gets past the check only under both new rules, and its record is
      // marked whatever the job's end
      if (seq_start && desc.supplied) assert (supplied_ok);
      if (u_dut.state_q == JobParamCmd && cmd_valid && desc.supplied) assert (supplied_ok);
      if (head_word && cpl_strm.data[CplSuppliedBit]) assert (supplied_ok);
      if (head_word && started_q) assert (cpl_strm.data[CplSuppliedBit] == desc.supplied);
    end
  end

  // step-by-step form: the mark is set by the check alone, and the descriptor stays put after it
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_dut.done_q) assert (!open_q);
      if (u_dut.state_q == JobDescCheck && u_dut.word_valid_q) begin
        assert (u_dut.alarm_seen_q || u_dut.err_q != '0);
      end
      if (u_dut.supplied_q) begin
        assert (supplied_ok && !desc_word_held);
        assert (u_dut.state_q != JobSnap && u_dut.state_q != JobSlot && u_dut.state_q != JobRing
                && u_dut.state_q != JobDescCmd && u_dut.state_q != JobDescRead
                && u_dut.state_q != JobDescCheck);
      end
      if (checked || past_params) assert (u_dut.supplied_q == desc.supplied && !desc_word_held);
      if (u_dut.state_q == JobParamCmd || past_params) assert (!u_dut.word_valid_q);
      if (started_q && busy) assert (!u_dut.word_valid_q && u_dut.supplied_q == desc.supplied);
    end
  end

  // the watched context waits behind others and is still admitted, and fetched jobs are recorded,
  // one of them aborted while another context waits and one marked as supplied
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (event_now.admit && u_dut.grant == watch_q && waited_q == WaitW'(2));
      cover (event_now.cpl_written);
      cover (event_now.cpl_written && aborted_q && waited_q != '0);
      cover (head_word && cpl_strm.data[CplSuppliedBit]);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{run, cmd_valid, dma_ready, owner, cmd, cpl_strm, window, desc, param};

endmodule
