module dpk_cmp_fv
  import dpk_pkg::*;
  import dpk_cmp_pkg::*;
(
    input logic                         clk_i,
    input logic                         en_in,
    input logic                         clear_in,
    input logic                         start_in,
    input dpk_cmp_cmd_t                 cmd_in,
    input dpk_strm_t                    acc_strm0_in,
    input dpk_strm_t                    acc_strm1_in,
    input dpk_strm_t                    ct_strm_in,
    input logic                         scratch_valid_in,
    input logic         [    WordW-1:0] scratch_data0_in,
    input logic         [    WordW-1:0] scratch_data1_in,
    input logic                         scratch_ready_in,
    input logic         [     CtxW-1:0] ctx_in,
    input logic                         key_ready_in,
    input logic         [RandSampW-1:0] rand_in,
    input logic                         rand_valid_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  dpk_strm_t scratch_strm0, scratch_strm1, out_strm0, out_strm1;
  logic done, acc_ready, ct_ready, scratch_ready, draw;
  logic key_valid, key_share;
  logic [KeyW-1:0] key_data;
  logic [CtxW-1:0] key_ctx;

  assign scratch_strm0 = '{valid: scratch_valid_in, last: 1'b0, strb: '1, data: scratch_data0_in};
  assign scratch_strm1 = '{valid: scratch_valid_in, last: 1'b0, strb: '1, data: scratch_data1_in};

  dpk_cmp u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seq_cmp_en_i       (en_in),
      .seq_cmp_clear_i    (clear_in),
      .seq_cmp_start_i    (start_in),
      .seq_cmp_cmd_i      (cmd_in),
      .seq_all_param_i    ('0),
      .cmp_seq_done_o     (done),
      .acc_cmp_strm0_i    (acc_strm0_in),
      .acc_cmp_strm1_i    (acc_strm1_in),
      .cmp_acc_ready_o    (acc_ready),
      .ct_cmp_strm_i      (ct_strm_in),
      .cmp_ct_ready_o     (ct_ready),
      .scratch_cmp_strm0_i(scratch_strm0),
      .scratch_cmp_strm1_i(scratch_strm1),
      .cmp_scratch_ready_o(scratch_ready),
      .cmp_scratch_strm0_o(out_strm0),
      .cmp_scratch_strm1_o(out_strm1),
      .scratch_cmp_ready_i(scratch_ready_in),
      .host_cmp_ctx_i     (ctx_in),
      .key_valid_o        (key_valid),
      .key_ready_i        (key_ready_in),
      .key_data_o         (key_data),
      .key_ctx_o          (key_ctx),
      .key_share_o        (key_share),
      .prng_cmp_rand_i    (rand_in),
      .prng_cmp_valid_i   (rand_valid_in),
      .cmp_prng_draw_o    (draw)
  );

  // the key command, the words it took and the beats given since its start
  logic clear, start, key_mode_q, give, stop;
  logic [KeyIdxW-1:0] taken_q;
  logic [KeyWords-1:0][WordW-1:0] share0_q, share1_q;
  logic [CtxW-1:0] ctx_q;
  logic owed1_q, gave0_q, gave1_q, gap_q, withdrawn_q, key_open_q, stopped_q;

  assign clear = en_in && clear_in;
  assign start = en_in && !clear_in && start_in;
  assign give  = key_valid && key_ready_in;

  // the enable falls while a key command is started and not yet done
  assign stop  = key_open_q && !en_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_mode_q <= 1'b0;
      taken_q <= '0;
      share0_q <= '0;
      share1_q <= '0;
      ctx_q <= '0;
      owed1_q <= 1'b0;
      gave0_q <= 1'b0;
      gave1_q <= 1'b0;
      gap_q <= 1'b0;
      withdrawn_q <= 1'b0;
      key_open_q <= 1'b0;
      stopped_q <= 1'b0;
    end else begin
      gap_q <= give && !key_share;
      if (clear) begin
        key_mode_q <= 1'b0;
        owed1_q <= 1'b0;
        withdrawn_q <= 1'b1;
        key_open_q <= 1'b0;
        stopped_q <= 1'b0;
      end else if (start) begin
        key_mode_q <= (cmd_in.mode == CmpKeyOut);
        taken_q <= '0;
        ctx_q <= ctx_in;
        owed1_q <= 1'b0;
        gave0_q <= 1'b0;
        gave1_q <= 1'b0;
        withdrawn_q <= 1'b0;
        key_open_q <= (cmd_in.mode == CmpKeyOut);
      end else begin
        if (done) key_open_q <= 1'b0;
        if (stop) begin
          withdrawn_q <= 1'b1;
          stopped_q   <= 1'b1;
        end
        if (key_mode_q && scratch_ready && scratch_valid_in) begin
          share0_q[taken_q] <= scratch_data0_in;
          share1_q[taken_q] <= scratch_data1_in;
          taken_q <= taken_q + 1'b1;
        end
        if (give) begin
          owed1_q <= !key_share;
          gave0_q <= gave0_q || !key_share;
          gave1_q <= gave1_q || key_share;
        end
      end
    end
  end

  // An abort or an alarm drops the enable in the middle of a key command, and the sequencer
  // enables the unit again only to clear it. The context changes only between jobs, and a new
  // command starts only once the last one is done.
  always @(*) begin
    if (rst_ni) begin
      if (stopped_q && en_in) assume (clear_in);
      if (u_dut.state_q != StIdle && u_dut.state_q != StDone) assume (ctx_in == ctx_q);
      if (start) assume (u_dut.state_q == StIdle || u_dut.state_q == StDone);
    end
  end

  // previous offer
  logic offer_q;
  logic [KeyW-1:0] data_q;
  logic [CtxW-1:0] key_ctx_q;
  logic share_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
      data_q <= '0;
      key_ctx_q <= '0;
      share_q <= 1'b0;
    end else begin
      offer_q <= key_valid && !key_ready_in;
      data_q <= key_data;
      key_ctx_q <= key_ctx;
      share_q <= key_share;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // zero while not offered, and nothing offered while disabled
      if (!key_valid) assert (key_data == '0 && key_ctx == '0 && !key_share);
      if (!en_in) assert (!key_valid && key_data == '0);

      // share 0 first, then one cycle low and zero, then share 1 of the same command
      if (key_valid) begin
        assert (key_mode_q && !withdrawn_q);
        assert (key_ctx == ctx_q);
        assert (key_share == owed1_q);
        assert (taken_q == '0 && !start);
      end
      if (gap_q) assert (!key_valid && key_data == '0);

      // one share at a time, each exactly as it was taken
      if (key_valid && !key_share) assert (key_data == share0_q);
      if (key_valid && key_share) assert (key_data == share1_q);

      // held while waiting, unless the enable's fall or a clear withdraws it, which leaves the port
      // zero at once
      if (offer_q && en_in && !clear_in) begin
        assert (key_valid);
        assert (key_data == data_q && key_ctx == key_ctx_q && key_share == share_q);
      end
      if (offer_q && (!en_in || clear_in)) begin
        assert (!key_valid && key_data == '0 && key_ctx == '0 && !key_share);
      end

      // no beat after a withdrawal until a new command
      if (clear) assert (!key_valid && key_data == '0);
      if (withdrawn_q) assert (!key_valid);

      // a key command is done only after both beats
      if (done && key_mode_q) assert (gave0_q && gave1_q);
    end
  end

  // step-by-step form, which makes the rule inductive
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_dut.state_q == StKeyIn) assert (key_mode_q && u_dut.word_q == taken_q);
      if (u_dut.state_q == StKeyIn || u_dut.state_q == StKeyOut0) begin
        for (int w = 0; w < int'(KeyWords); w++) begin
          if (u_dut.state_q == StKeyOut0 || KeyIdxW'(w) < taken_q) begin
            assert (u_dut.hold0_q[w] == share0_q[w] && u_dut.hold1_q[w] == share1_q[w]);
          end
        end
        assert (!gave0_q && !gave1_q && !owed1_q);
      end
      if (u_dut.state_q == StKeyOut0) begin
        assert (u_dut.show0_q && u_dut.key_valid_q && !u_dut.key_share_q && !u_dut.load1_q);
        assert (u_dut.key1_q == '0 && u_dut.key_ctx_q == ctx_q && key_mode_q && taken_q == '0);
      end
      if (u_dut.state_q == StKeyGap) begin
        assert (u_dut.load1_q && !u_dut.key_valid_q && u_dut.key1_q == '0);
        assert (u_dut.hold1_q == share1_q && u_dut.hold0_q == '0 && !u_dut.show0_q);
        assert (owed1_q && gave0_q && !gave1_q && key_mode_q && taken_q == '0);
        assert (gap_q || stopped_q);
      end
      if (u_dut.state_q == StKeyOut1) begin
        assert (!u_dut.load1_q && u_dut.key_valid_q && u_dut.key_share_q && !u_dut.show0_q);
        assert (u_dut.key1_q == share1_q && u_dut.hold1_q == '0 && u_dut.hold0_q == '0);
        assert (u_dut.key_ctx_q == ctx_q);
        assert (owed1_q && gave0_q && !gave1_q && key_mode_q && taken_q == '0);
      end
      if (u_dut.state_q == StDone && key_mode_q) assert (gave0_q && gave1_q);
      if (u_dut.state_q != StKeyOut0 && u_dut.state_q != StKeyOut1) begin
        assert (!u_dut.key_valid_q && u_dut.key1_q == '0 && !u_dut.show0_q);
        assert (u_dut.key_ctx_q == '0 && !u_dut.key_share_q);
      end
      if (u_dut.state_q != StKeyGap) assert (!u_dut.load1_q);
      if (key_mode_q) begin
        assert (u_dut.state_q == StKeyIn || u_dut.state_q == StKeyOut0
                || u_dut.state_q == StKeyGap || u_dut.state_q == StKeyOut1
                || u_dut.state_q == StDone);
      end else begin
        assert (u_dut.state_q != StKeyIn && u_dut.state_q != StKeyOut0
                && u_dut.state_q != StKeyGap && u_dut.state_q != StKeyOut1);
      end
      if (!key_mode_q) assert (!owed1_q);
      if (withdrawn_q) assert (stopped_q || u_dut.state_q == StIdle && !key_mode_q);
      if (stopped_q) assert (key_open_q && withdrawn_q);
      if (key_open_q) begin
        assert (key_mode_q && !withdrawn_q || stopped_q);
        assert (u_dut.state_q != StIdle);
      end
      if (key_mode_q && u_dut.state_q != StDone) assert (key_open_q);
      if (u_dut.state_q != StKeyGap) assert (!gap_q || u_dut.state_q == StIdle);
    end
  end

  // both beats of a key are given, one after a stall, and a beat is withdrawn by a clear or by the
  // enable's fall
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (give && key_share && offer_q);
      cover (offer_q && clear);
      cover (offer_q && !en_in);
      cover (stopped_q && clear && u_dut.state_q == StKeyOut1);
      cover (done && key_mode_q);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{acc_ready, ct_ready, draw, out_strm0, out_strm1};

endmodule
