module dpk_mul_ctrl
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          seq_mul_en_i,
    input  logic                          seq_mul_clear_i,
    input  logic                          seq_mul_start_i,
    input  dpk_mul_cmd_t                  seq_mul_cmd_i,
    input  logic         [        NW-1:0] ctrl_n_i,
    input  logic         [     LaneW-1:0] ctrl_lanes_log2_i,
    input  logic                          prng_mul_valid_i,
    input  logic                          prep_ctrl_ready_i,
    input  logic                          prep_ctrl_aux_busy_i,
    output dpk_mul_cmd_t                  ctrl_prep_cmd_o,
    output logic         [       LaneW:0] ctrl_prep_lanes_o,
    output logic         [  MaxLanes-1:0] ctrl_lane_o,
    output logic         [        NW-1:0] ctrl_n_o,
    output logic         [WordCountW-1:0] ctrl_m_o,
    output logic         [      BitW-1:0] ctrl_gap_o,
    output logic         [        NW-1:0] ctrl_cand_mask_o,
    output logic                          ctrl_go_o,
    output logic                          ctrl_advance_o,
    output logic                          ctrl_mask_shift_o,
    output logic         [     StepW-1:0] ctrl_step_o,
    output logic                          ctrl_load_o,
    output logic                          ctrl_setup_o,
    output logic                          ctrl_first_o,
    output logic                          ctrl_prep_restart_o,
    output logic                          ctrl_prep_start_o,
    output logic                          mul_seq_done_o,
    output logic                          mul_prng_draw_o,
    output logic                          mul_prng_boundary_o,
    output logic                          mul_conv_stall_o
);

  typedef enum logic [2:0] {
    CtrlIdle,
    CtrlWait,
    CtrlLoad,
    CtrlSetup,
    CtrlSweep,
    CtrlBound,
    CtrlDone
  } ctrl_state_e;

  ctrl_state_e state_q, state_d;

  dpk_mul_cmd_t cmd_q;
  logic [NW-1:0] n_q;
  logic [WordCountW-1:0] m_q;
  logic [BitW-1:0] gap_q;
  logic [NW-1:0] cand_mask_q;
  logic [LaneW-1:0] lanes_log2_q;
  logic [8:0] chunks_q;
  logic [8:0] chunk_q;
  logic first_q;
  logic kick_q;
  logic [2:0] prime_q;
  logic primed;
  logic prime_en;
  logic draw;
  logic [StepW-1:0] step_q;
  logic job_en;
  logic chunk_en;
  logic kick_en;
  logic step_en;
  logic start;
  logic go;
  logic advance;
  logic sweep_end;
  logic last_chunk;

  logic [NW-1:0] n_in;
  logic [NW-1:0] smear;
  logic [LaneW-1:0] lanes_log2_in;
  logic [8:0] chunks_in;

  assign start = seq_mul_start_i && (state_q == CtrlIdle);
  assign go = seq_mul_en_i && prng_mul_valid_i && (state_q != CtrlIdle);
  assign advance = go && (state_q == CtrlSweep);
  assign sweep_end = advance && (step_q == StepW'(m_q) + StepW'(SweepTail - 1));
  assign last_chunk = (chunk_q + 9'd1 == chunks_q);

  // job constants
  assign n_in = ctrl_n_i;
  assign lanes_log2_in = (ctrl_lanes_log2_i > LaneW'(2)) ? LaneW'(2) : ctrl_lanes_log2_i;
  assign chunks_in = (9'(seq_mul_cmd_i.weight) + (9'd1 << lanes_log2_in) - 9'd1) >> lanes_log2_in;

  always_comb begin
    smear = n_in - NW'(1);
    for (int s = 1; s < NW; s = s * 2) begin
      smear = smear | (smear >> s);
    end
  end

  assign job_en = seq_mul_en_i && (seq_mul_clear_i || start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
      n_q <= '0;
      m_q <= '0;
      gap_q <= '0;
      cand_mask_q <= '0;
      lanes_log2_q <= '0;
      chunks_q <= '0;
    end else if (job_en) begin
      if (seq_mul_clear_i) begin
        cmd_q <= '0;
        n_q <= '0;
        m_q <= '0;
        gap_q <= '0;
        cand_mask_q <= '0;
        lanes_log2_q <= '0;
        chunks_q <= '0;
      end else begin
        cmd_q <= seq_mul_cmd_i;
        n_q <= n_in;
        m_q <= words_of_bits(n_in);
        gap_q <= BitW'(-n_in);
        cand_mask_q <= smear;
        lanes_log2_q <= lanes_log2_in;
        chunks_q <= chunks_in;
      end
    end
  end

  // chunk sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CtrlIdle:  if (start) state_d = CtrlWait;
      CtrlWait:  if (prep_ctrl_ready_i && primed) state_d = CtrlLoad;
      CtrlLoad:  state_d = CtrlSetup;
      CtrlSetup: state_d = CtrlSweep;
      CtrlSweep: if (sweep_end) state_d = last_chunk ? CtrlDone : CtrlBound;
      CtrlBound: state_d = prep_ctrl_ready_i ? CtrlLoad : CtrlWait;
      CtrlDone:  state_d = CtrlIdle;
      default:   state_d = CtrlIdle;
    endcase
    if (seq_mul_clear_i) state_d = CtrlIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CtrlIdle;
    end else if (seq_mul_en_i) begin
      state_q <= state_d;
    end
  end

  assign chunk_en = seq_mul_en_i && (seq_mul_clear_i || start || (state_q == CtrlBound));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
      first_q <= 1'b0;
    end else if (chunk_en) begin
      if (seq_mul_clear_i || start) begin
        chunk_q <= '0;
        first_q <= !seq_mul_clear_i;
      end else begin
        chunk_q <= chunk_q + 9'd1;
        first_q <= 1'b0;
      end
    end
  end

  // the next chunk is prepared from the cycle after its predecessor is loaded
  assign kick_en = seq_mul_en_i && (seq_mul_clear_i || start || kick_q
                 || ((state_q == CtrlLoad) && !last_chunk));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_q <= 1'b0;
    end else if (kick_en) begin
      kick_q <= !seq_mul_clear_i && !kick_q;
    end
  end

  // the mask shift register is filled with words of this job before the first sweep
  assign primed   = (prime_q == 3'(MaskWords));
  assign prime_en = seq_mul_en_i && (seq_mul_clear_i || start || (draw && !primed));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime_q <= '0;
    end else if (prime_en) begin
      prime_q <= (seq_mul_clear_i || start) ? '0 : prime_q + 3'd1;
    end
  end

  // sweep step
  assign step_en = seq_mul_en_i && (seq_mul_clear_i || (state_q == CtrlSetup) || advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (step_en) begin
      if (seq_mul_clear_i || (state_q == CtrlSetup)) begin
        step_q <= '0;
      end else begin
        step_q <= step_q + StepW'(1);
      end
    end
  end

  assign ctrl_prep_cmd_o   = cmd_q;
  assign ctrl_prep_lanes_o = (LaneW + 1)'(1) << lanes_log2_q;
  for (genvar r = 0; r < MaxLanes; r++) begin : g_lane
    assign ctrl_lane_o[r] = ((LaneW + 1)'(r) < ctrl_prep_lanes_o);
  end
  assign ctrl_n_o = n_q;
  assign ctrl_m_o = m_q;
  assign ctrl_gap_o = gap_q;
  assign ctrl_cand_mask_o = cand_mask_q;
  assign ctrl_go_o = go;
  assign ctrl_advance_o = advance;
  assign ctrl_step_o = step_q;
  assign ctrl_load_o = seq_mul_en_i && (state_q == CtrlLoad);
  assign ctrl_setup_o = seq_mul_en_i && (state_q == CtrlSetup);
  assign ctrl_first_o = first_q;
  assign ctrl_prep_restart_o = start;
  assign ctrl_prep_start_o = seq_mul_en_i && kick_q;

  assign mul_seq_done_o = seq_mul_en_i && (state_q == CtrlDone);
  assign draw = go && ((state_q == CtrlSweep) || prep_ctrl_aux_busy_i
                      || ((state_q == CtrlWait) && !primed));
  assign mul_prng_draw_o = draw;

  // the mask register moves on the first draws of a job and then on advances only, so two
  // advances in a row always take neighbouring words, also across a chunk boundary
  assign ctrl_mask_shift_o = advance || (draw && !primed);
  assign mul_prng_boundary_o = seq_mul_en_i && (state_q == CtrlBound);
  assign mul_conv_stall_o = !(seq_mul_en_i && prng_mul_valid_i);

endmodule
