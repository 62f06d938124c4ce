bind dpk_mul dpk_mul_chk u_mul_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .seq_mul_en_i(seq_mul_en_i),
    .seq_mul_clear_i(seq_mul_clear_i),
    .mul_seq_done_o(mul_seq_done_o),
    .prng_mul_valid_i(prng_mul_valid_i),
    .mul_prng_draw_o(mul_prng_draw_o),
    .mul_prng_want_o(mul_prng_want_o),
    .mul_prng_boundary_o(mul_prng_boundary_o),
    .mul_conv_stall_o(mul_conv_stall_o),
    .mul_conv_submodn_o(mul_conv_submodn_o),
    .conv_result_valid(conv_mul_submodn_i.valid),
    .mul_coef0_req_o(mul_coef0_req_o),
    .mul_coef1_req_o(mul_coef1_req_o),
    .mul_dense_req_o(mul_dense_req_o),
    .mul_acc0_rd_o(mul_acc0_rd_o),
    .acc0_wr_cs(mul_acc0_wr_o.cs),
    .acc0_wr_addr(mul_acc0_wr_o.addr),
    .mul_acc1_rd_o(mul_acc1_rd_o),
    .acc1_wr_cs(mul_acc1_wr_o.cs),
    .acc1_wr_addr(mul_acc1_wr_o.addr),
    .ctrl_lane(ctrl_lane),
    .ctrl_n(ctrl_n),
    .ctrl_m(ctrl_m),
    .ctrl_sweep_end(ctrl_sweep_end),
    .ctrl_advance(ctrl_advance),
    .ctrl_setup(ctrl_setup),
    .ctrl_first(ctrl_first),
    .lane_dummy({
      g_lane[3].u_branch.entry_q.dummy,
      g_lane[2].u_branch.entry_q.dummy,
      g_lane[1].u_branch.entry_q.dummy,
      g_lane[0].u_branch.entry_q.dummy
    }),
    .prep_expects_result((u_prep.state_q == u_prep.PrepIssue) || (u_prep.state_q == u_prep.PrepWait)),
    .conv_result(conv_mul_submodn_i),
    .stage_rot({
      u_prep.entry[3].rot, u_prep.entry[2].rot, u_prep.entry[1].rot, u_prep.entry[0].rot
    }),
    .stage_pos({
      u_prep.entry[3].pos, u_prep.entry[2].pos, u_prep.entry[1].pos, u_prep.entry[0].pos
    }),
    .state_digest(256'({
      u_ctrl.state_q,
      u_ctrl.step_q,
      u_ctrl.chunk_q,
      u_ctrl.sel_count_q,
      u_ctrl.issued_q,
      u_prep.state_q,
      u_prep.req_count_q,
      u_prep.rsp_count_q,
      u_prep.rot_q,
      u_mask.sigma_q,
      branch_wr_word[0],
      u_wr0.out_q,
      u_wr1.addr_q
    })),
    .rand_run(seq_mul_en_i && !seq_mul_clear_i && (u_ctrl.state_q != u_ctrl.CtrlIdle)),
    .rand_need(seq_mul_en_i && (u_ctrl.state_q != u_ctrl.CtrlIdle)
               && (((u_ctrl.state_q == u_ctrl.CtrlSweep) && !(u_ctrl.both && (u_ctrl.sel_count_q == '0)))
                   || prep_ctrl_aux_busy || ((u_ctrl.state_q == u_ctrl.CtrlWait) && !u_ctrl.primed)
                   || (u_ctrl.hide_q && u_ctrl.aux_free
                       && ((u_ctrl.tj_wanted && !u_ctrl.tj_valid_q)
                           || (!u_ctrl.sel_full && (u_ctrl.state_q != u_ctrl.CtrlDone)))))),
    .rand_frozen({
      u_ctrl.prime_q,
      u_ctrl.sel_q,
      u_ctrl.sel_count_q,
      u_mask.shift_q,
      u_mask.sigma_q,
      u_mask.sigma_out_q,
      u_prep.rot_q
    }),
    .sweep_frozen({u_ctrl.issued_q, u_ctrl.pos_q, u_ctrl.drain_q, u_ctrl.step_q})
);

bind dpk_mul dpk_p4_chk u_p4_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .seq_mul_en_i    (seq_mul_en_i),
    .seq_mul_clear_i (seq_mul_clear_i),
    .seq_mul_start_i (seq_mul_start_i),
    .mul_prng_draw_o (mul_prng_draw_o),
    .ctrl_advance    (ctrl_advance),
    .ctrl_lane       (ctrl_lane),
    .prng_mask_word  (prng_mask_word),
    .mask_branch_word(mask_branch_word),
    .mask_wr_word    (mask_wr_word),
    .shift_en        (u_mask.shift_en)
);

bind dpk_mul dpk_mul_rand_chk u_rand_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .seq_mul_en_i(seq_mul_en_i),
    .seq_mul_clear_i(seq_mul_clear_i),
    .prng_mul_valid_i(prng_mul_valid_i),
    .mul_prng_draw_o(mul_prng_draw_o),
    .ctrl_advance(ctrl_advance),
    .sampler_take(ctrl_go && (u_prep.state_q == u_prep.PrepSample)),
    .conv_window((u_prep.state_q == u_prep.PrepIssue) || (u_prep.state_q == u_prep.PrepWait)),
    .hiding_take(u_ctrl.tj_take),
    .select_take(u_ctrl.sel_refill),
    .mul_conv_submodn_rand_o(mul_conv_submodn_rand_o),
    .mask_take(u_mask.shift_en[0] && !seq_mul_clear_i)
);

bind dpk_mul_branch dpk_p5_chk u_p5_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .seq_mul_en_i         (seq_mul_en_i),
    .seq_mul_clear_i      (seq_mul_clear_i),
    .ctrl_branch_lane_i   (ctrl_branch_lane_i),
    .ctrl_branch_advance_i(ctrl_branch_rd_i.advance),
    .ctrl_branch_insert_i(ctrl_branch_rd_i.insert),
    .ctrl_branch_insert_pos_i(ctrl_branch_rd_i.insert_pos),
    .entry_pos            (entry_q.pos),
    .entry_insert         (entry_q.insert),
    .entry_dummy          (entry_q.dummy),
    .stage_en             (stage_en),
    .onehot               (onehot),
    .mask_branch_word_i   (mask_branch_word_i),
    .insert_q             (insert_q),
    .extract_word         (extract_word),
    .out_q                (out_q),
    .lane_enable(entry_en || (read_en != '0) || tag_en || g_win[0].win_en || g_win[1].win_en
                 || g_head_seg[0].g_head[0].head_en || g_head_seg[0].g_head[1].head_en
                 || g_head_seg[1].g_head[0].head_en || g_head_seg[1].g_head[1].head_en || stage_en)
);

bind dpk_mul_prep dpk_mul_gate_chk u_gate_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .seq_mul_en_i(seq_mul_en_i),
    .seq_mul_clear_i(seq_mul_clear_i),
    .ctrl_prep_start_i(ctrl_prep_start_i),
    .ctrl_prep_go_i(ctrl_prep_go_i),
    .insert(ctrl_prep_cmd_i.insert),
    .conv_mul_submodn_i(conv_mul_submodn_i),
    .result_q(result_q),
    .gate_open({
      g_entry[3].g_share[1].u_share.open_q,
      g_entry[3].g_share[0].u_share.open_q,
      g_entry[2].g_share[1].u_share.open_q,
      g_entry[2].g_share[0].u_share.open_q,
      g_entry[1].g_share[1].u_share.open_q,
      g_entry[1].g_share[0].u_share.open_q,
      g_entry[0].g_share[1].u_share.open_q,
      g_entry[0].g_share[0].u_share.open_q
    }),
    .share_q(share_q)
);

bind dpk_mul dpk_mul_sweep_chk u_sweep_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .seq_mul_en_i(seq_mul_en_i),
    .seq_mul_clear_i(seq_mul_clear_i),
    .mul_dense_req_o(mul_dense_req_o),
    .acc_rd_cs(mul_acc0_rd_o.cs),
    .acc_rd_addr(mul_acc0_rd_o.addr),
    .acc0_wr_cs(mul_acc0_wr_o.cs),
    .acc0_wr_addr(mul_acc0_wr_o.addr),
    .ctrl_lane(ctrl_lane),
    .ctrl_m(ctrl_m),
    .ctrl_setup(ctrl_setup),
    .ctrl_first(ctrl_first),
    .ctrl_sweep_end(ctrl_sweep_end),
    .hidden(u_ctrl.hide_q),
    .lane_dummy({
      g_lane[3].u_branch.entry_q.dummy,
      g_lane[2].u_branch.entry_q.dummy,
      g_lane[1].u_branch.entry_q.dummy,
      g_lane[0].u_branch.entry_q.dummy
    }),
    .seg_len(u_ctrl.seg_len_q),
    .read_seg(ctrl_rd.read_seg),
    .acc_rd_seg(u_ctrl.tok_q[4].seg),
    .acc_wr_seg(u_ctrl.tok_q[5].seg),
    .wr_rot({u_wr1.rot_q, u_wr0.rot_q}),
    .wr_write_addr({u_wr1.write_addr_q, u_wr0.write_addr_q}),
    .wr_addr({u_wr1.addr_q, u_wr0.addr_q})
);

bind dpk_mul dpk_mul_job_chk u_job_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .hiding(seq_all_param_i.hiding),
    .state_q(u_ctrl.state_q),
    .n_q(u_ctrl.n_q),
    .m_q(u_ctrl.m_q),
    .hide_q(u_ctrl.hide_q),
    .tj_valid_q(u_ctrl.tj_valid_q),
    .t1_q(u_ctrl.t1_q),
    .len_a_q(u_ctrl.len_a_q),
    .seg_start_q(u_ctrl.seg_start_q),
    .seg_len_q(u_ctrl.seg_len_q),
    .seg_total_q(u_ctrl.seg_total_q),
    .wr_start_q(u_ctrl.wr_start_q),
    .issued_q(u_ctrl.issued_q),
    .pos_q(u_ctrl.pos_q),
    .drain_q(u_ctrl.drain_q),
    .rot({
      g_lane[3].u_branch.start_bit_q,
      g_lane[2].u_branch.start_bit_q,
      g_lane[1].u_branch.start_bit_q,
      g_lane[0].u_branch.start_bit_q,
      g_lane[3].u_branch.entry_q.rot,
      g_lane[2].u_branch.entry_q.rot,
      g_lane[1].u_branch.entry_q.rot,
      g_lane[0].u_branch.entry_q.rot,
      u_prep.entry[3].rot,
      u_prep.entry[2].rot,
      u_prep.entry[1].rot,
      u_prep.entry[0].rot,
      u_prep.result_q,
      u_prep.rot_q,
      u_wr1.rot_q,
      u_wr0.rot_q
    }),
    .seq_mul_en_i(seq_mul_en_i),
    .seq_mul_clear_i(seq_mul_clear_i),
    .last_chunk(u_ctrl.last_chunk),
    .kick_q(u_ctrl.kick_q),
    .aux_busy(prep_ctrl_aux_busy),
    .issue(u_ctrl.issue),
    .elig_q(u_ctrl.elig_q),
    .elig_d(u_ctrl.elig_d)
);
