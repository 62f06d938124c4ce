module dpk_route_step_fv
  import dpk_pkg::*;
  import dpk_seq_pkg::*;
(
    input logic                           clk_i,
    input logic                           alarm_in,
    input logic                           start_in,
    input dpk_desc_t                      desc_in,
    input dpk_param_t                     param_in,
    input logic          [      CtxW-1:0] ctx_in,
    input logic                           abort_in,
    input dpk_unit_vec_t                  done_in,
    input logic                           prng_ready_in,
    input logic                           prng_err_in,
    input logic          [PrngCountW-1:0] prng_left_in,
    input logic                           dma_ready_in,
    input logic                           dma_done_in,
    input logic          [           1:0] dma_err_in,
    input logic                           key_ok_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic host_done, host_ready, reseed, boundary, dma_valid;
  logic zero, flush, zero_all, dma_gate_next;
  logic [CtAddrW-1:0] zero_addr;
  logic [MaxLanes-1:0] lane_gate;
  dpk_status_e status;
  dpk_param_t param;
  dpk_unit_vec_t unit_en, unit_start, unit_clear, unit_gate;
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
      .ZeroWords (4),
      .ResetWords(8)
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
      .seq_all_gate_o       (unit_gate),
      .seq_mul_lane_gate_o  (lane_gate),
      .seq_dma_gate_next_o  (dma_gate_next),
      .seq_prng_reseed_o    (reseed),
      .prng_seq_ready_i     (prng_ready_in),
      .seq_prng_boundary_o  (boundary),
      .prng_seq_err_i       (prng_err_in),
      .prng_seq_left_i      (prng_left_in),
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

  localparam dpk_unit_vec_t RouteUnit = dpk_unit_vec_t'(1) << UnitRoute;
  localparam dpk_unit_vec_t SpongeUnits = (dpk_unit_vec_t'(1) << UnitKeccak)
      | (dpk_unit_vec_t'(1) << UnitSamp);

  // the sponge is the only sink of the aligned stream
  logic sponge_only;
  assign sponge_only = (route_cfg.absorb_src != SrcNone) && (route_cfg.dma_wr_src == SrcNone)
      && !route_cfg.dense_from_dma && !route_cfg.dense_from_ct && (route_cfg.scratch_src != SrcDma)
      && !route_cfg.ct_from_dma && !route_cfg.acc_xor && !route_cfg.ct_to_cmp;

  logic route_start, route_clear;
  assign route_start = unit_en[UnitRoute] && unit_start[UnitRoute];
  assign route_clear = unit_en[UnitRoute] && unit_clear[UnitRoute];

  // dones still owed before the aligner of the step is empty, any one of them will do
  dpk_unit_vec_t owed_q;
  logic fallen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      fallen_q <= 1'b0;
    end else if (route_clear) begin
      owed_q   <= '0;
      fallen_q <= 1'b0;
    end else if (route_start) begin
      owed_q <= u_dut.step_q.wait_done[UnitRoute] ? RouteUnit
                                                  : (u_dut.step_q.wait_done & SpongeUnits);
    end else begin
      if ((done_in & owed_q) != '0) owed_q <= '0;
      if ((owed_q != '0) && !unit_en[UnitRoute]) fallen_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // a step that starts the route waits for its done, or hands the sponge its whole input and
      // waits for the sponge or the sampler behind it
      if (route_start) begin
        assert (u_dut.step_q.wait_done[UnitRoute] || (unit_start[UnitKeccak] && sponge_only
            && (keccak_cmd.absorb_bytes == route_cfg.align_bytes)
            && ((u_dut.step_q.wait_done & SpongeUnits) != '0)));
      end

      // while a done is owed the step neither ends nor restarts the route, and the enable falls
      // only when the job stops
      if (owed_q != '0) begin
        assert (!u_dut.pc_en);
        assert (!route_start);
        assert (unit_en[UnitRoute] || u_dut.stop_q);
      end

      // after such a fall the route comes back only with its clear
      if (fallen_q && unit_en[UnitRoute]) assert (unit_clear[UnitRoute]);
    end
  end

  // a route done, a sponge-fed step ended by its sampler, and a stop with a done owed
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover ((owed_q == RouteUnit) && done_in[UnitRoute]);
      cover ((owed_q != '0) && (owed_q != RouteUnit) && done_in[UnitSamp]);
      cover (fallen_q && route_clear);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{host_done, status, reseed, boundary, dma_valid, zero, flush, zero_all,
                            zero_addr, param, unit_gate, lane_gate, dma_gate_next, samp_cmd,
                            mul_cmd, rm_cmd, rs_cmd, cmp_cmd, draw_cmd, dma_cmd};

endmodule
