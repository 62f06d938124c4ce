module dpk_seq_fv
  import dpk_pkg::*;
  import dpk_seq_pkg::*;
#(
    parameter int unsigned ZeroWords  = 4,
    parameter int unsigned ResetWords = 8
) (
    input logic                     clk_i,
    input logic                     alarm_in,
    input logic                     start_in,
    input dpk_desc_t                desc_in,
    input dpk_param_t               param_in,
    input logic          [CtxW-1:0] ctx_in,
    input logic                     abort_in,
    input dpk_unit_vec_t            done_in,
    input logic                     prng_ready_in,
    input logic                     prng_err_in,
    input logic                     dma_ready_in,
    input logic                     dma_done_in,
    input logic          [     1:0] dma_err_in,
    input logic                     key_ok_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic host_done, host_ready, reseed, boundary, dma_valid;
  logic zero, flush, zero_all;
  logic [CtAddrW-1:0] zero_addr;
  dpk_status_e status;
  dpk_param_t param;
  dpk_unit_vec_t unit_en, unit_start, unit_clear;
  dpk_keccak_cmd_t keccak_cmd;
  dpk_samp_cmd_t samp_cmd;
  dpk_mul_cmd_t mul_cmd;
  dpk_rm_cmd_t rm_cmd;
  dpk_rs_cmd_t rs_cmd;
  dpk_cmp_cmd_t cmp_cmd;
  dpk_draw_cmd_t draw_cmd;
  dpk_dma_cmd_t dma_cmd;
  dpk_route_cfg_t route_cfg;

  dpk_seq #(
      .ZeroWords (ZeroWords),
      .ResetWords(ResetWords)
  ) u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alarm_i              (alarm_in),
      .host_seq_start_i     (start_in),
      .host_seq_desc_i      (desc_in),
      .host_seq_param_i     (param_in),
      .host_seq_ctx_i       (ctx_in),
      .host_seq_abort_i     (abort_in),
      .seq_host_done_o      (host_done),
      .seq_host_status_o    (status),
      .seq_host_ready_o     (host_ready),
      .seq_all_param_o      (param),
      .seq_all_en_o         (unit_en),
      .seq_all_start_o      (unit_start),
      .seq_all_clear_o      (unit_clear),
      .all_seq_done_i       (done_in),
      .seq_keccak_cmd_o     (keccak_cmd),
      .seq_samp_cmd_o       (samp_cmd),
      .seq_mul_cmd_o        (mul_cmd),
      .seq_rm_cmd_o         (rm_cmd),
      .seq_rs_cmd_o         (rs_cmd),
      .seq_cmp_cmd_o        (cmp_cmd),
      .cmp_seq_key_ok_i     (key_ok_in),
      .seq_prng_draw_cmd_o  (draw_cmd),
      .seq_prng_reseed_o    (reseed),
      .prng_seq_ready_i     (prng_ready_in),
      .seq_prng_boundary_o  (boundary),
      .prng_seq_err_i       (prng_err_in),
      .seq_dma_cmd_valid_o  (dma_valid),
      .seq_dma_cmd_o        (dma_cmd),
      .dma_seq_cmd_ready_i  (dma_ready_in),
      .dma_seq_done_i       (dma_done_in),
      .dma_seq_err_i        (dma_err_in),
      .seq_route_cfg_o      (route_cfg),
      .seq_route_zero_o     (zero),
      .seq_route_flush_o    (flush),
      .seq_route_zero_all_o (zero_all),
      .seq_route_zero_addr_o(zero_addr)
  );

  // the host starts a job only when the sequencer is ready
  always @(*) begin
    if (rst_ni && start_in) assume (host_ready);
  end

  // A running step that could write a ram: a unit that writes the coefficient, dense or
  // accumulator rams, or a route select into the scratch, dense, ciphertext or accumulator rams.
  // Clears and steps that only read, deliver or compare write nothing, and in a sweep the zero
  // writes take the ram ports.
  localparam dpk_unit_vec_t WriterUnits = (dpk_unit_vec_t'(1) << UnitConv)
      | (dpk_unit_vec_t'(1) << UnitSamp) | (dpk_unit_vec_t'(1) << UnitMul)
      | (dpk_unit_vec_t'(1) << UnitRm) | (dpk_unit_vec_t'(1) << UnitRs);

  logic ram_write, route_writes;
  dpk_unit_vec_t unit_run;

  assign unit_run = unit_en & ~unit_clear;
  assign route_writes = (route_cfg.scratch_src != SrcNone) || route_cfg.dense_from_samp
      || route_cfg.dense_from_dma || route_cfg.dense_from_ct || route_cfg.ct_from_dma
      || route_cfg.acc_xor;
  assign ram_write = u_dut.in_step && !zero
      && (((unit_run & WriterUnits) != '0) || (unit_run[UnitRoute] && route_writes));

  // addresses zeroed since the last admission and the last ram write, and since reset
  logic admit;
  logic [ZeroWords-1:0] swept_q;
  logic [ResetWords-1:0] swept_all_q;
  logic first_q;

  assign admit = start_in && host_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q <= '0;
      swept_all_q <= '0;
      first_q <= 1'b1;
    end else begin
      for (int a = 0; a < int'(ZeroWords); a++) begin
        if (admit || ram_write) swept_q[a] <= 1'b0;
        else if (zero && zero_addr == CtAddrW'(a)) swept_q[a] <= 1'b1;
      end
      for (int a = 0; a < int'(ResetWords); a++) begin
        if (zero && zero_all && zero_addr == CtAddrW'(a)) swept_all_q[a] <= 1'b1;
      end
      if (admit) first_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // no job is admitted before every address has been zeroed since the last job and its last
      // ram write, and the first job waits for the sweep of every address after reset
      if (admit) begin
        assert (&swept_q);
        if (first_q) assert (&swept_all_q);
      end

      // the sweep stays within the words of its kind
      if (zero) begin
        assert (32'(zero_addr) < (zero_all ? ResetWords : ZeroWords));
      end
    end
  end

  // step-by-step form, which makes the rule inductive
  localparam int unsigned StateDrain = 6;

  logic drain;
  assign drain = int'(u_dut.state_q) == StateDrain;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // a stop in the sweep of a job leaves the count for one cycle of the drain
      if (!zero && !drain) assert (u_dut.sweep_q == '0);
      if (drain) assert (32'(u_dut.sweep_q) < (zero_all ? ResetWords : ZeroWords));
      if (zero) begin
        assert (32'(u_dut.sweep_q) < (zero_all ? ResetWords : ZeroWords));
        for (int a = 0; a < int'(ZeroWords); a++) begin
          if (CtAddrW'(a) < zero_addr) assert (swept_q[a]);
        end
        for (int a = 0; a < int'(ResetWords); a++) begin
          if (zero_all && CtAddrW'(a) < zero_addr) assert (swept_all_q[a]);
        end
        if (first_q) assert (zero_all);
      end
      if (flush || host_done || host_ready) assert (&swept_q);

      // once the zeroization of a job is over no step writes a ram until the next admission
      if (u_dut.zeroed_q) assert (&swept_q && !ram_write);
      if ((flush || host_ready) && first_q) assert (&swept_all_q);
      if (u_dut.job_q) assert (!first_q);
      if (first_q && !host_ready && !flush && !(alarm_in && !u_dut.alarm_seen_q)) begin
        assert (u_dut.sweep_all_q);
      end
      if (first_q) assert (!host_done);
    end
  end

  // prng requests only while the prng is enabled and clocked, and the multiplier only with it
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (reseed || boundary) assert (unit_en[UnitPrng] && u_dut.gate_q[UnitPrng]);
      if (unit_en[UnitMul]) assert (unit_en[UnitPrng]);
    end
  end

  // a job ends, the sweep runs and the next job is admitted; an alarm during a job
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (admit && !first_q);
      cover (admit && !first_q && status == StAlarm);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{host_done, dma_valid, flush, param, unit_start, keccak_cmd, samp_cmd,
                            mul_cmd, rm_cmd, rs_cmd, cmp_cmd, draw_cmd, dma_cmd, route_cfg};

endmodule
