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
    PrepLoad,
    PrepReady
  } prep_state_e;

  // converted values of an entry, each in its own register
  localparam int unsigned EntryShares = 2;
  localparam int unsigned ShareRot = 0;
  localparam int unsigned SharePos = 1;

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

  logic [MaxLanes-1:0] dummy_q;
  logic [MaxLanes-1:0] insert_q;
  logic flags_en;
  logic wipe;
  logic [NW-1:0] result_q;
  logic [MaxLanes-1:0][EntryShares-1:0] share_open;
  logic [MaxLanes-1:0][EntryShares-1:0][NW-1:0] share_q;
  dpk_mul_entry_t [MaxLanes-1:0] entry;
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
      PrepWait: if (rsp_fire && (rsp_count_q + SlotCountW'(1) == req_count_q)) state_d = PrepLoad;
      PrepLoad: state_d = PrepReady;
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
  assign flags_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_prep_start_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dummy_q  <= '0;
      insert_q <= '0;
    end else if (flags_en) begin
      for (int r = 0; r < MaxLanes; r++) begin
        dummy_q[r]  <= !seq_mul_clear_i && ((LaneW + 1)'(r) >= real_lanes);
        insert_q[r] <= !seq_mul_clear_i && ctrl_prep_cmd_i.insert;
      end
    end
  end

  // The arithmetic shares of a chunk all carry the same s_A^(1), so no register input may see two
  // of them. Each share register therefore sits on its own clock gate with the result copy straight
  // on its data input, and its gate opens only in the cycle after that copy took its own result.
  // A clear or a chunk start zeroes the copy first and opens every gate one cycle later.
  assign wipe = seq_mul_clear_i || ctrl_prep_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) result_q <= '0;
    else if (seq_mul_en_i) result_q <= wipe ? '0 : conv_mul_submodn_i.sa0;
  end

  for (genvar r = 0; r < MaxLanes; r++) begin : g_entry
    for (genvar f = 0; f < EntryShares; f++) begin : g_share
      assign share_open[r][f] = seq_mul_en_i && (wipe || (rsp_fire
                              && (rsp_slot.lane == LaneW'(r)) && (rsp_slot.second == (f == SharePos))));

      dpk_mul_gated_reg #(
          .Width(NW)
      ) u_share (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .open_i(share_open[r][f]),
          .data_i(result_q),
          .data_o(share_q[r][f])
      );
    end

    assign entry[r] = '{
            dummy: dummy_q[r],
            insert: insert_q[r],
            rot: share_q[r][ShareRot],
            pos: share_q[r][SharePos]
        };
  end

  assign prep_branch_entry_o = entry;
  assign prep_wr_rot_o = rot_q;
  assign prep_ctrl_ready_o = (state_q == PrepReady);

endmodule
