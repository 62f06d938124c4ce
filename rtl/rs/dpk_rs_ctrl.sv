module dpk_rs_ctrl
  import dpk_pkg::*;
  import dpk_rs_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         seq_rs_en_i,
    input  logic                         seq_rs_clear_i,
    input  logic                         seq_rs_start_i,
    input  dpk_rs_cmd_t                  seq_rs_cmd_i,
    input  logic          [         7:0] seq_rs_n1_i,
    input  logic          [         7:0] seq_rs_k_i,
    input  logic          [         5:0] seq_rs_delta_i,
    input  logic                         rm_rs_valid_i,
    input  logic                         scratch_rs_valid_i,
    input  logic                         rm_rs_ready_i,
    input  logic                         scratch_rs_ready_i,
    input  logic                         prng_rs_valid_i,
    output logic                         ctrl_rm_ready_o,
    output logic                         ctrl_scratch_ready_o,
    output logic                         ctrl_done_o,
    output logic                         ctrl_draw_o,
    output dpk_rs_state_e                ctrl_state_o,
    output logic          [ SymIdxW-1:0] ctrl_idx_o,
    output logic          [  CoefIdxW:0] ctrl_group_o,
    output logic          [   StepW-1:0] ctrl_step_o,
    output logic          [   StepW-1:0] ctrl_step_copy_o    [StepCopies],
    output logic                         ctrl_clear_o,
    output logic                         ctrl_start_o,
    output logic                         ctrl_adv_o,
    output logic                         ctrl_sym_take_o,
    output logic                         ctrl_word_take_o,
    output logic                         ctrl_dsc_issue_o,
    output logic                         ctrl_upd_issue_o,
    output logic                         ctrl_upd_last_o,
    output logic          [  CoefIdxW:0] ctrl_upd_high_o,
    output logic          [  CoefIdxW:0] ctrl_delta_o,
    output logic          [  CoefIdxW:0] ctrl_delta2_o,
    output logic          [CoefIdxW-1:0] ctrl_upd_steps_m1_o,
    output logic          [         3:0] ctrl_out_words_m1_o
);

  dpk_rs_state_e                state_q;
  logic          [ SymIdxW-1:0] idx_q;
  logic          [  CoefIdxW:0] grp_q;
  logic          [   StepW-1:0] step_q;
  logic          [   StepW-1:0] step_copy_q  [StepCopies];
  logic                         clear;
  logic                         start;
  logic                         adv;
  logic                         sym_take;
  logic                         word_take;
  logic                         dsc_issue;
  logic                         upd_issue;
  logic                         upd_last;
  logic          [  CoefIdxW:0] upd_hi;
  logic          [  CoefIdxW:0] t;
  logic          [  CoefIdxW:0] t2;
  logic          [CoefIdxW-1:0] upd_steps_m1;
  logic          [         3:0] out_words_m1;

  assign ctrl_state_o = state_q;
  assign ctrl_idx_o = idx_q;
  assign ctrl_group_o = grp_q;
  assign ctrl_step_o = step_q;
  assign ctrl_step_copy_o = step_copy_q;
  assign ctrl_clear_o = clear;
  assign ctrl_start_o = start;
  assign ctrl_adv_o = adv;
  assign ctrl_sym_take_o = sym_take;
  assign ctrl_word_take_o = word_take;
  assign ctrl_dsc_issue_o = dsc_issue;
  assign ctrl_upd_issue_o = upd_issue;
  assign ctrl_upd_last_o = upd_last;
  assign ctrl_upd_high_o = upd_hi;
  assign ctrl_delta_o = t;
  assign ctrl_delta2_o = t2;
  assign ctrl_upd_steps_m1_o = upd_steps_m1;
  assign ctrl_out_words_m1_o = out_words_m1;

  localparam int unsigned LfsrChunkW = 3;

  // job sizes
  logic [7:0] n1, k;
  logic [CoefIdxW-1:0] dsc_chunks_m1;
  logic [LfsrChunkW-1:0] lfsr_chunks_m1;
  logic [4:0] groups_m1;
  logic [2:0] syn_passes_m1;

  assign n1 = seq_rs_n1_i;
  assign k = seq_rs_k_i;
  assign t = {1'b0, seq_rs_delta_i};
  assign t2 = {seq_rs_delta_i, 1'b0};
  assign out_words_m1 = 4'((k + 8'd7) >> 3) - 4'd1;
  assign dsc_chunks_m1 = CoefIdxW'(t >> 2);
  assign upd_steps_m1 = CoefIdxW'(t >> 1);
  assign groups_m1 = 5'((n1 - 8'd1) >> 2);
  assign syn_passes_m1 = (t2 > 7'd60) ? 3'd5 : (t2 > 7'd48) ? 3'd4 : (t2 > 7'd36) ? 3'd3 :
      (t2 > 7'd24) ? 3'd2 : (t2 > 7'd12) ? 3'd1 : 3'd0;
  assign lfsr_chunks_m1 = syn_passes_m1;

  // control
  dpk_rs_state_e state_d;
  logic [SymIdxW-1:0] idx_d;
  logic [CoefIdxW:0] grp_d;
  logic [StepW-1:0] step_d;
  logic run, masked, draw;
  logic sym_give, word_give;

  assign run = seq_rs_en_i && !seq_rs_clear_i;
  assign clear = seq_rs_en_i && seq_rs_clear_i;
  assign start = run && seq_rs_start_i;
  assign masked = (state_q == StBmDsc) || (state_q == StBmZero) || (state_q == StBmUpd)
      || (state_q == StOmega) || (state_q == StForney);
  assign draw = run && !start && masked && prng_rs_valid_i;
  assign adv = run && !start && (!masked || prng_rs_valid_i);
  assign ctrl_draw_o = draw;

  assign ctrl_rm_ready_o = run && (state_q == StRecv);
  assign sym_take = ctrl_rm_ready_o && rm_rs_valid_i && !start;
  assign ctrl_scratch_ready_o = run && (state_q == StEncIn);
  assign word_take = ctrl_scratch_ready_o && scratch_rs_valid_i && !start;
  assign sym_give = run && !start && (state_q == StEncOut) && rm_rs_ready_i;
  assign word_give = run && !start && (state_q == StOut) && scratch_rs_ready_i;
  assign ctrl_done_o = seq_rs_en_i && (state_q == StDone);

  // step positions
  logic omega_last;

  assign dsc_issue = (state_q == StBmDsc) && (step_q <= StepW'(dsc_chunks_m1));
  assign upd_issue = (state_q == StBmUpd) && (step_q <= StepW'(upd_steps_m1));
  assign upd_last = (state_q == StBmUpd) && (step_q == StepW'(upd_steps_m1));
  assign upd_hi = t - {1'b0, step_q, 1'b0};
  assign omega_last = (grp_q == t - 7'd1) && (idx_q == SymIdxW'(grp_q >> 2));

  always_comb begin
    state_d = state_q;
    idx_d   = idx_q;
    grp_d   = grp_q;
    step_d  = step_q;
    unique case (state_q)
      StRecv: begin
        if (sym_take) begin
          idx_d = idx_q + 1'b1;
          if (8'(idx_q) == n1 - 8'd1) begin
            state_d = StSynSet;
            grp_d   = '0;
            step_d  = '0;
          end
        end
      end
      StSynSet: begin
        step_d = step_q + 1'b1;
        if (step_q == StepW'(PubLanes - 1)) begin
          state_d = StSynRun;
          idx_d   = SymIdxW'(n1 - 8'd1);
        end
      end
      StSynRun: begin
        idx_d = idx_q - 1'b1;
        if (idx_q == '0) begin
          step_d = '0;
          grp_d  = grp_q + 1'b1;
          if (grp_q == 7'(syn_passes_m1)) begin
            state_d = StBmDsc;
            grp_d   = '0;
          end else begin
            state_d = StSynSet;
          end
        end
      end
      StBmDsc: begin
        step_d = step_q + 1'b1;
        if (step_q == StepW'(dsc_chunks_m1) + StepW'(MulLatency)) begin
          state_d = StBmZero;
          step_d  = '0;
        end
      end
      StBmZero: begin
        step_d = step_q + 1'b1;
        if (step_q == StepW'(ZeroCycles - 1)) begin
          state_d = StBmUpd;
          step_d  = '0;
        end
      end
      StBmUpd: begin
        step_d = step_q + 1'b1;
        if (step_q == StepW'(upd_steps_m1) + StepW'(MulLatency)) begin
          step_d = '0;
          grp_d  = grp_q + 1'b1;
          if (grp_q == t2 - 7'd1) begin
            state_d = StOmega;
            grp_d   = '0;
            idx_d   = '0;
          end else begin
            state_d = StBmDsc;
          end
        end
      end
      StOmega: begin
        if (step_q != '0 || omega_last) begin
          step_d = step_q + 1'b1;
          if (step_q == StepW'(MulLatency)) begin
            state_d = StChSet;
            step_d  = '0;
            grp_d   = '0;
          end
        end else if (idx_q == SymIdxW'(grp_q >> 2)) begin
          idx_d = '0;
          grp_d = grp_q + 1'b1;
        end else begin
          idx_d = idx_q + 1'b1;
        end
      end
      StChSet: begin
        step_d = step_q + 1'b1;
        if (step_q == StepW'(ChienLanes - 1)) begin
          state_d = StChRun;
          idx_d   = SymIdxW'(t);
        end
      end
      StChRun: begin
        idx_d = idx_q - 1'b1;
        if (idx_q == '0) begin
          state_d = StForney;
          step_d  = '0;
        end
      end
      StForney: begin
        step_d = step_q + 1'b1;
        if (step_q == StepW'(ForneySteps - 1)) begin
          step_d = '0;
          grp_d  = grp_q + 1'b1;
          if (grp_q == 7'(groups_m1)) begin
            state_d = StOut;
            idx_d   = '0;
          end else begin
            state_d = StChSet;
          end
        end
      end
      StOut: begin
        if (word_give) begin
          idx_d = idx_q + 1'b1;
          if (idx_q == SymIdxW'(out_words_m1)) state_d = StDone;
        end
      end
      StEncIn: begin
        if (word_take) begin
          idx_d = idx_q + 1'b1;
          if (idx_q == SymIdxW'(out_words_m1)) begin
            state_d = StLfsrFeed;
            idx_d   = SymIdxW'(k - 8'd1);
          end
        end
      end
      StLfsrFeed: begin
        state_d = StLfsrRun;
        step_d  = '0;
      end
      StLfsrRun: begin
        step_d = step_q + 1'b1;
        if (step_q == StepW'(lfsr_chunks_m1)) begin
          idx_d = idx_q - 1'b1;
          if (idx_q == '0) begin
            state_d = StEncOut;
            idx_d   = '0;
          end else begin
            state_d = StLfsrFeed;
          end
        end
      end
      StEncOut: begin
        if (sym_give) begin
          idx_d = idx_q + 1'b1;
          if (8'(idx_q) == n1 - 8'd1) state_d = StDone;
        end
      end
      default: ;
    endcase
    if (start) begin
      state_d = (seq_rs_cmd_i.mode == RsEncode) ? StEncIn : StRecv;
      idx_d   = '0;
      grp_d   = '0;
      step_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      idx_q   <= '0;
      grp_q   <= '0;
      step_q  <= '0;
    end else if (clear || start || adv) begin
      state_q <= clear ? StIdle : state_d;
      idx_q   <= clear ? '0 : idx_d;
      grp_q   <= clear ? '0 : grp_d;
      step_q  <= clear ? '0 : step_d;
    end
  end

  // The public lanes index the syndromes and the generator through adders on the step, and one
  // step register would drive well over a hundred loads there. Each group of three lanes therefore
  // has its own copy, which synthesis keeps apart from the step register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < StepCopies; c++) step_copy_q[c] <= '0;
    end else if (clear || start || adv) begin
      for (int c = 0; c < StepCopies; c++) step_copy_q[c] <= clear ? '0 : step_d;
    end
  end

  // no size reaches the top count bit
  logic unused_count;

  assign unused_count = dsc_chunks_m1[CoefIdxW-1];

endmodule
