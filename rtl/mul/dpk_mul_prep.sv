module dpk_mul_prep
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               seq_mul_en_i,
    input  logic                               seq_mul_clear_i,
    input  logic                               ctrl_prep_restart_i,
    input  logic                               ctrl_prep_start_i,
    input  logic                               ctrl_prep_take_i,
    input  logic                               ctrl_prep_go_i,
    input  dpk_mul_cmd_t                       ctrl_prep_cmd_i,
    input  logic             [        LaneW:0] ctrl_prep_lanes_i,
    input  logic             [         NW-1:0] ctrl_prep_n_i,
    input  logic             [         NW-1:0] ctrl_prep_cand_mask_i,
    input  logic             [RandMulAuxW-1:0] prng_aux_word_i,
    output logic                               prep_ctrl_ready_o,
    output logic                               prep_ctrl_aux_busy_o,
    output dpk_mul_entry_t   [   MaxLanes-1:0] prep_branch_entry_o,
    output logic             [         NW-1:0] prep_wr_rot_o,
    output dpk_coef_req_t                      mul_coef0_req_o,
    output dpk_coef_req_t                      mul_coef1_req_o,
    input  logic             [      CoefW-1:0] coef0_mul_rdata_i,
    input  logic             [      CoefW-1:0] coef1_mul_rdata_i,
    output dpk_submodn_req_t                   mul_conv_submodn_o,
    output logic             [RandMulAuxW-1:0] mul_conv_submodn_rand_o,
    input  dpk_submodn_rsp_t                   conv_mul_submodn_i
);

  typedef enum logic [2:0] {
    PrepIdle,
    PrepSample,
    PrepIssue,
    PrepWait,
    PrepReady
  } prep_state_e;

  prep_state_e state_q, state_d;
  logic state_en;

  logic [7:0] index_q;
  logic [7:0] remaining;
  logic [LaneW:0] real_lanes;
  logic index_en;

  logic [NW-1:0] cand;
  logic cand_ok;
  logic [NW-1:0] rot_q;
  logic rot_en;

  logic [LaneW-1:0] lane_q;
  logic second_q;
  logic phase_q;
  logic slot_last;
  logic slot_en;
  logic read_fire;
  logic req_fire;
  logic rsp_fire;

  dpk_mul_slot_t [SlotCount-1:0] tag_q;
  logic [SlotCountW-1:0] req_count_q;
  logic [SlotCountW-1:0] rsp_count_q;
  dpk_mul_slot_t rsp_slot;
  logic count_en;

  dpk_mul_entry_t [MaxLanes-1:0] entry_q;
  logic [CoefAddrW-1:0] coef_addr;

  // entries left for this chunk
  assign remaining = ctrl_prep_cmd_i.weight - index_q;
  assign real_lanes = ({1'b0, remaining} < 9'(ctrl_prep_lanes_i))
                    ? (LaneW + 1)'(remaining) : ctrl_prep_lanes_i;

  // common rotation share by rejection
  assign cand = prng_aux_word_i[CandW-1:0] & ctrl_prep_cand_mask_i;
  assign cand_ok = (cand < ctrl_prep_n_i);

  // one conversion request every second cycle, each one read cycle ahead
  assign read_fire = ctrl_prep_go_i && (state_q == PrepIssue) && !phase_q;
  assign req_fire = ctrl_prep_go_i && (state_q == PrepIssue) && phase_q;
  assign rsp_fire = ctrl_prep_go_i && conv_mul_submodn_i.valid
                  && ((state_q == PrepIssue) || (state_q == PrepWait));
  assign slot_last = ((LaneW + 1)'(lane_q) + (LaneW + 1)'(1) == real_lanes)
                   && (second_q || !ctrl_prep_cmd_i.insert);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PrepIdle: if (ctrl_prep_start_i) state_d = PrepSample;
      PrepSample: if (ctrl_prep_go_i && cand_ok) state_d = PrepIssue;
      PrepIssue: if (req_fire && slot_last) state_d = PrepWait;
      PrepWait: if (rsp_fire && (rsp_count_q + SlotCountW'(1) == req_count_q)) state_d = PrepReady;
      PrepReady: if (ctrl_prep_take_i) state_d = PrepIdle;
      default: state_d = PrepIdle;
    endcase
    if (seq_mul_clear_i || ctrl_prep_restart_i) state_d = PrepIdle;
  end

  assign state_en = seq_mul_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PrepIdle;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  // support index of the first entry of the chunk
  assign index_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_prep_restart_i
                  || ((state_q == PrepReady) && ctrl_prep_take_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (index_en) begin
      if (seq_mul_clear_i || ctrl_prep_restart_i) begin
        index_q <= '0;
      end else begin
        index_q <= index_q + 8'(ctrl_prep_lanes_i);
      end
    end
  end

  assign rot_en = seq_mul_en_i && (seq_mul_clear_i
                || ((state_q == PrepSample) && ctrl_prep_go_i && cand_ok));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q <= '0;
    end else if (rot_en) begin
      rot_q <= seq_mul_clear_i ? '0 : cand;
    end
  end

  // slot walk, lanes in order, the second vector's entry after the first's
  assign slot_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_prep_start_i || read_fire || req_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q   <= '0;
      second_q <= 1'b0;
      phase_q  <= 1'b0;
    end else if (slot_en) begin
      if (seq_mul_clear_i || ctrl_prep_start_i) begin
        lane_q   <= '0;
        second_q <= 1'b0;
        phase_q  <= 1'b0;
      end else if (read_fire) begin
        phase_q <= 1'b1;
      end else begin
        phase_q <= 1'b0;
        if (!second_q && ctrl_prep_cmd_i.insert) begin
          second_q <= 1'b1;
        end else begin
          second_q <= 1'b0;
          lane_q   <= lane_q + LaneW'(1);
        end
      end
    end
  end

  assign coef_addr = (second_q ? ctrl_prep_cmd_i.sparse2_base : ctrl_prep_cmd_i.sparse1_base)
                   + CoefAddrW'(index_q) + CoefAddrW'(lane_q);
  assign mul_coef0_req_o = '{
          cs: read_fire,
          we: 1'b0,
          addr: read_fire ? coef_addr : '0,
          wdata: '0
      };
  assign mul_coef1_req_o = '{
          cs: read_fire,
          we: 1'b0,
          addr: read_fire ? coef_addr : '0,
          wdata: '0
      };

  assign mul_conv_submodn_o = '{
          valid: req_fire,
          share0: req_fire ? coef0_mul_rdata_i : '0,
          share1: req_fire ? coef1_mul_rdata_i : '0,
          sa1: req_fire ? rot_q : '0
      };

  // aux bits go to the conversion from the first read to the last result, never with the sampler
  assign mul_conv_submodn_rand_o = ((state_q == PrepIssue) || (state_q == PrepWait))
                                 ? prng_aux_word_i : '0;
  assign prep_ctrl_aux_busy_o = (state_q == PrepSample) || (state_q == PrepIssue)
                              || (state_q == PrepWait);

  // destinations of the requests in flight
  assign count_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_prep_start_i || req_fire || rsp_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      req_count_q <= '0;
      rsp_count_q <= '0;
    end else if (count_en) begin
      if (seq_mul_clear_i || ctrl_prep_start_i) begin
        tag_q <= '0;
        req_count_q <= '0;
        rsp_count_q <= '0;
      end else begin
        if (req_fire) begin
          tag_q[req_count_q[SlotW-1:0]] <= '{lane: lane_q, second: second_q};
          req_count_q <= req_count_q + SlotCountW'(1);
        end
        if (rsp_fire) begin
          rsp_count_q <= rsp_count_q + SlotCountW'(1);
        end
      end
    end
  end

  assign rsp_slot = tag_q[rsp_count_q[SlotW-1:0]];

  // staging entries for the next chunk
  for (genvar r = 0; r < MaxLanes; r++) begin : g_entry
    logic entry_en;
    logic entry_rsp;

    assign entry_rsp = rsp_fire && (rsp_slot.lane == LaneW'(r));
    assign entry_en  = seq_mul_en_i && (seq_mul_clear_i || ctrl_prep_start_i || entry_rsp);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[r] <= '0;
      end else if (entry_en) begin
        if (seq_mul_clear_i) begin
          entry_q[r] <= '0;
        end else if (ctrl_prep_start_i) begin
          entry_q[r] <= '{
              dummy: ((LaneW + 1)'(r) >= real_lanes),
              insert: ctrl_prep_cmd_i.insert,
              rot: '0,
              pos: '0
          };
        end else if (rsp_slot.second) begin
          entry_q[r].pos <= conv_mul_submodn_i.sa0;
        end else begin
          entry_q[r].rot <= conv_mul_submodn_i.sa0;
        end
      end
    end
  end

  assign prep_branch_entry_o = entry_q;
  assign prep_wr_rot_o = rot_q;
  assign prep_ctrl_ready_o = (state_q == PrepReady);

endmodule
