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
    input dpk_strm_t                    keccak_strm0_in,
    input dpk_strm_t                    keccak_strm1_in,
    input logic                         wr_ready_in,
    input logic                         scratch_valid_in,
    input logic         [    WordW-1:0] scratch_data0_in,
    input logic         [    WordW-1:0] scratch_data1_in,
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

  dpk_strm_t scratch_strm0, scratch_strm1, wr_strm0, wr_strm1;
  logic done, acc_ready, ct_ready, keccak_ready, scratch_ready, draw;
  logic key_ok, key_valid, key_share;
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
      .keccak_cmp_strm0_i (keccak_strm0_in),
      .keccak_cmp_strm1_i (keccak_strm1_in),
      .cmp_keccak_ready_o (keccak_ready),
      .cmp_wr_strm0_o     (wr_strm0),
      .cmp_wr_strm1_o     (wr_strm1),
      .wr_cmp_ready_i     (wr_ready_in),
      .scratch_cmp_strm0_i(scratch_strm0),
      .scratch_cmp_strm1_i(scratch_strm1),
      .cmp_scratch_ready_o(scratch_ready),
      .host_cmp_ctx_i     (ctx_in),
      .cmp_seq_key_ok_o   (key_ok),
      .key_valid_o        (key_valid),
      .key_ready_i        (key_ready_in),
      .key_data_o         (key_data),
      .key_ctx_o          (key_ctx),
      .key_share_o        (key_share),
      .prng_cmp_rand_i    (rand_in),
      .prng_cmp_valid_i   (rand_valid_in),
      .cmp_prng_draw_o    (draw)
  );

  // The key command, the key it must give and the beats given since its start. A key port step
  // gives the output register as it stands at the start, a key load the words it took.
  logic clear, start, key_cmd, load_cmd, key_mode_q, load_mode_q, give, stop;
  logic [1:0] taken_q;
  logic [KeyWords-1:0][WordW-1:0] share0_q, share1_q;
  logic [CtxW-1:0] ctx_q;
  logic owed1_q, gave0_q, gave1_q, gap_q, withdrawn_q, key_open_q, stopped_q;

  assign clear = en_in && clear_in;
  assign start = en_in && !clear_in && start_in;
  assign give = key_valid && key_ready_in;
  assign load_cmd = (cmd_in.mode == CmpKeyLoad);
  assign key_cmd = (cmd_in.mode == CmpKeyOut) || load_cmd;

  // the enable falls while a key command is started and not yet done
  assign stop = key_open_q && !en_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_mode_q <= 1'b0;
      load_mode_q <= 1'b0;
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
        load_mode_q <= 1'b0;
        owed1_q <= 1'b0;
        withdrawn_q <= 1'b1;
        key_open_q <= 1'b0;
        stopped_q <= 1'b0;
      end else if (start) begin
        key_mode_q <= key_cmd;
        load_mode_q <= load_cmd;
        taken_q <= '0;
        share0_q <= u_dut.out0_q;
        share1_q <= u_dut.out1_q;
        ctx_q <= ctx_in;
        owed1_q <= 1'b0;
        gave0_q <= 1'b0;
        gave1_q <= 1'b0;
        withdrawn_q <= 1'b0;
        key_open_q <= key_cmd;
      end else begin
        if (done) key_open_q <= 1'b0;
        if (stop) begin
          withdrawn_q <= 1'b1;
          stopped_q   <= 1'b1;
        end
        if (scratch_ready) begin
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

      // one share at a time, each exactly the output register's share, which a key load takes
      // from the scratch
      if (key_valid && !key_share) assert (key_data == share0_q && key_data == u_dut.out0_q);
      if (key_valid && key_share) assert (key_data == share1_q && key_data == u_dut.out1_q);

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

      // a key command is done only after both beats, or with none when the output register did
      // not take exactly one complete select or key load
      if (done && key_mode_q) assert (gave0_q && gave1_q || !gave0_q && !gave1_q && !key_ok);
      if (key_valid) assert (key_ok && u_dut.out_loads_q == OutLoadsW'(KeyWords));
    end
  end

  // step-by-step form, which makes the rule inductive
  logic key_state, out_state;

  assign key_state = u_dut.state_q == StKeyIn || u_dut.state_q == StKeyOut0
      || u_dut.state_q == StKeyGap || u_dut.state_q == StKeyOut1;
  assign out_state = u_dut.state_q == StKeyOut0 || u_dut.state_q == StKeyGap
      || u_dut.state_q == StKeyOut1;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_dut.state_q == StKeyIn) begin
        assert (key_mode_q && load_mode_q && u_dut.phase_q == PhaseW'(taken_q));
        for (int w = 0; w < int'(KeyWords); w++) begin
          if (w < int'(taken_q)) begin
            assert (u_dut.out0_q[int'(KeyWords)-int'(taken_q)+w] == share0_q[w]);
            assert (u_dut.out1_q[int'(KeyWords)-int'(taken_q)+w] == share1_q[w]);
          end
        end
        assert (!gave0_q && !gave1_q && !owed1_q);
      end
      if (out_state) begin
        assert (u_dut.out0_q == share0_q && u_dut.out1_q == share1_q);
        assert (key_mode_q && taken_q == '0);
      end
      if (u_dut.state_q == StKeyOut0) begin
        assert (u_dut.show0_q && !u_dut.show1_q && u_dut.key_ctx_q == ctx_q);
        assert (!gave0_q && !gave1_q && !owed1_q);
      end
      if (u_dut.state_q == StKeyGap) begin
        assert (!u_dut.show0_q && !u_dut.show1_q && u_dut.key_ctx_q == '0);
        assert (owed1_q && gave0_q && !gave1_q);
        assert (gap_q || stopped_q);
      end
      if (u_dut.state_q == StKeyOut1) begin
        assert (u_dut.show1_q && !u_dut.show0_q && u_dut.key_ctx_q == ctx_q);
        assert (owed1_q && gave0_q && !gave1_q);
      end
      if (u_dut.state_q == StDone && key_mode_q) begin
        assert (gave0_q && gave1_q || !gave0_q && !gave1_q && !key_ok);
      end
      if (u_dut.state_q == StKeyGap || u_dut.state_q == StKeyOut1) assert (key_ok);
      if (u_dut.state_q != StKeyOut0 && u_dut.state_q != StKeyOut1) begin
        assert (!u_dut.show0_q && !u_dut.show1_q && u_dut.key_ctx_q == '0);
      end
      if (u_dut.sel_write_q) begin
        assert (u_dut.state_q == StSelect || u_dut.state_q == StSelEnd);
      end
      if (key_mode_q)
        assert (key_state || u_dut.state_q == StDone);
        else assert (!key_state && !owed1_q);
      if (load_mode_q) assert (key_mode_q);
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

  // A key write gives the words of one share of the output register, word 0 first, each once,
  // and leaves the register as it found it
  logic wr_mode_q, wr_share_q, wr_offer_q, wr_give, wr_valid;
  logic [2:0] wr_taken_q;
  logic [KeyWords-1:0][WordW-1:0] wr_start0_q, wr_start1_q, wr_turned0, wr_turned1;
  dpk_strm_t wr_prev0_q, wr_prev1_q, wr_owed0, wr_owed1;

  assign wr_valid = wr_strm0.valid || wr_strm1.valid;
  assign wr_give  = wr_valid && wr_ready_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_mode_q   <= 1'b0;
      wr_share_q  <= 1'b0;
      wr_taken_q  <= '0;
      wr_start0_q <= '0;
      wr_start1_q <= '0;
    end else if (clear) begin
      wr_mode_q <= 1'b0;
    end else if (start) begin
      wr_mode_q   <= (cmd_in.mode == CmpKeyWrite);
      wr_share_q  <= cmd_in.share;
      wr_taken_q  <= '0;
      wr_start0_q <= u_dut.out0_q;
      wr_start1_q <= u_dut.out1_q;
    end else if (wr_give) begin
      wr_taken_q <= wr_taken_q + 1'b1;
    end
  end

  // previous word offered, for the hold rule across cycles with the enable low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_offer_q <= 1'b0;
      wr_prev0_q <= '0;
      wr_prev1_q <= '0;
    end else if (en_in) begin
      wr_offer_q <= wr_valid && !wr_ready_in && !clear_in;
      wr_prev0_q <= wr_strm0;
      wr_prev1_q <= wr_strm1;
    end
  end

  // the register as the words taken so far leave it, and the word owed next
  always_comb begin
    for (int w = 0; w < int'(KeyWords); w++) begin
      wr_turned0[w] = wr_start0_q[2'(w)+wr_taken_q[1:0]];
      wr_turned1[w] = wr_start1_q[2'(w)+wr_taken_q[1:0]];
    end
    wr_owed0 = '0;
    wr_owed1 = '0;
    if (!wr_share_q) begin
      wr_owed0 = '{
          valid: 1'b1,
          last: wr_taken_q == 3'(KeyWords - 1),
          strb: '1,
          data: wr_start0_q[wr_taken_q[1:0]]
      };
    end else begin
      wr_owed1 = '{
          valid: 1'b1,
          last: wr_taken_q == 3'(KeyWords - 1),
          strb: '1,
          data: wr_start1_q[wr_taken_q[1:0]]
      };
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // only the commanded share's stream, only in a write step, zero otherwise
      if (!wr_strm0.valid) assert (wr_strm0 == '0);
      if (!wr_strm1.valid) assert (wr_strm1 == '0);
      if (wr_valid) begin
        assert (wr_mode_q && en_in && !clear_in && wr_taken_q < 3'(KeyWords));
        assert (wr_share_q ? !wr_strm0.valid : !wr_strm1.valid);
        assert (key_ok && u_dut.out_loads_q == OutLoadsW'(KeyWords));
      end

      // each word in order and once, the last one marked
      if (wr_strm0.valid) begin
        assert (wr_strm0.data == wr_start0_q[wr_taken_q[1:0]] && wr_strm0.strb == '1);
        assert (wr_strm0.last == (wr_taken_q == 3'(KeyWords - 1)));
      end
      if (wr_strm1.valid) begin
        assert (wr_strm1.data == wr_start1_q[wr_taken_q[1:0]] && wr_strm1.strb == '1);
        assert (wr_strm1.last == (wr_taken_q == 3'(KeyWords - 1)));
      end

      // a word not taken is offered again unchanged at the next enabled cycle
      if (wr_offer_q && en_in && !clear_in) begin
        assert (wr_strm0 == wr_prev0_q && wr_strm1 == wr_prev1_q);
      end

      // done after the fourth word, or at once and without a word when the key is not allowed,
      // with the register back in place
      if (done && wr_mode_q) begin
        assert (wr_taken_q == (key_ok ? 3'(KeyWords) : '0));
        assert (u_dut.out0_q == wr_start0_q && u_dut.out1_q == wr_start1_q);
      end

      // step-by-step form
      if (u_dut.state_q == StWrite) begin
        assert (wr_mode_q && u_dut.share_q == wr_share_q);
        assert (u_dut.phase_q == PhaseW'(wr_taken_q) && wr_taken_q < 3'(KeyWords));
        assert (u_dut.out0_q == (wr_share_q ? wr_start0_q : wr_turned0));
        assert (u_dut.out1_q == (wr_share_q ? wr_turned1 : wr_start1_q));
      end
      if (wr_mode_q) assert (u_dut.state_q == StWrite || u_dut.state_q == StDone);
      if (u_dut.state_q == StDone && wr_mode_q) begin
        assert (wr_taken_q == (key_ok ? 3'(KeyWords) : '0));
        assert (u_dut.out0_q == wr_start0_q && u_dut.out1_q == wr_start1_q);
      end
      if (wr_mode_q && !key_ok) assert (wr_taken_q == '0);
      if (wr_offer_q) begin
        assert (u_dut.state_q == StWrite && wr_prev0_q == wr_owed0 && wr_prev1_q == wr_owed1);
        assert (key_ok);
      end
    end
  end

  // both beats of a key are given, one after a stall, and a beat is withdrawn by a clear or by the
  // enable's fall; a key load, a key port step and a key write each finish
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (give && key_share && offer_q);
      cover (offer_q && clear);
      cover (offer_q && !en_in);
      cover (stopped_q && clear && u_dut.state_q == StKeyOut1);
      cover (done && key_mode_q && load_mode_q);
      cover (done && key_mode_q && !load_mode_q && share0_q != '0);
      cover (done && wr_mode_q && wr_share_q && wr_start1_q != '0);
      cover (wr_offer_q && !en_in);
      cover (done && wr_mode_q && !key_ok);
      cover (done && key_mode_q && !load_mode_q && !key_ok);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{acc_ready, ct_ready, keccak_ready, draw};

endmodule
