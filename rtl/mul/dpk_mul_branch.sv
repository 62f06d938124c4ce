module dpk_mul_branch
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            seq_mul_en_i,
    input  logic                            seq_mul_clear_i,
    input  logic                            ctrl_branch_lane_i,
    input  logic                            ctrl_branch_load_i,
    input  logic                            ctrl_branch_setup_i,
    input  logic                            ctrl_branch_advance_i,
    input  logic           [     StepW-1:0] ctrl_branch_step_i,
    input  logic           [        NW-1:0] ctrl_branch_n_i,
    input  logic           [WordCountW-1:0] ctrl_branch_m_i,
    input  logic           [      BitW-1:0] ctrl_branch_gap_i,
    input  dpk_mul_entry_t                  prep_branch_entry_i,
    input  logic           [     WordW-1:0] mask_branch_word_i,
    output dpk_dense_req_t                  mul_dense_req_o,
    input  logic           [     WordW-1:0] dense_mul_rdata_i,
    output logic           [     WordW-1:0] branch_wr_word_o
);

  dpk_mul_entry_t entry_q;
  logic entry_en;

  logic [NW-1:0] start_bit;
  logic [DenseAddrW-1:0] read_addr_q;
  logic [BitW-1:0] read_bit_q;
  logic read_wrap_q;
  logic setup_en;
  logic read_issue;
  logic read_last_word;
  logic [StepW-1:0] last_addr;
  dpk_mul_tag_t read_tag_q;
  logic read_en;

  logic [2:0][WordW-1:0] win_q;
  dpk_mul_tag_t [2:0] win_tag_q;
  logic [WordW-1:0] head_q;
  logic [WordW-1:0] win_in;
  dpk_mul_tag_t win_tag_in;
  logic win_en;
  logic head_en;

  logic [OffsetW-1:0] extract_offset;
  logic [WordW-1:0] extract_word;
  logic [WordW-1:0] onehot;
  logic [StepW-1:0] insert_step;
  logic [WordW-1:0] insert_q;
  logic [WordW-1:0] out_q;
  logic stage_en;

  // entry of this chunk
  assign entry_en = seq_mul_en_i && (seq_mul_clear_i || (ctrl_branch_lane_i && ctrl_branch_load_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (entry_en) begin
      entry_q <= seq_mul_clear_i ? '0 : prep_branch_entry_i;
    end
  end

  // first source bit of the sweep, (n - rot) mod n
  assign start_bit = (entry_q.rot == '0) ? '0 : ctrl_branch_n_i - entry_q.rot;

  // rotated word address
  assign last_addr = ctrl_branch_m_i - StepW'(1);
  assign read_last_word = (StepW'(read_addr_q) == last_addr);
  assign read_issue = ctrl_branch_lane_i && ctrl_branch_advance_i && !entry_q.dummy
                    && (ctrl_branch_step_i < ctrl_branch_m_i);
  assign setup_en = seq_mul_en_i && (seq_mul_clear_i || (ctrl_branch_lane_i && ctrl_branch_setup_i));
  assign read_en = setup_en || (seq_mul_en_i && read_issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q <= '0;
      read_bit_q  <= '0;
      read_wrap_q <= 1'b0;
      read_tag_q  <= '0;
    end else if (read_en) begin
      if (seq_mul_clear_i) begin
        read_addr_q <= '0;
        read_bit_q  <= '0;
        read_wrap_q <= 1'b0;
        read_tag_q  <= '0;
      end else if (ctrl_branch_setup_i) begin
        read_addr_q <= start_bit[NW-1:BitW];
        read_bit_q  <= start_bit[BitW-1:0];
        read_wrap_q <= 1'b0;
        read_tag_q  <= '0;
      end else begin
        read_addr_q <= read_last_word ? '0 : read_addr_q + DenseAddrW'(1);
        read_wrap_q <= read_wrap_q || read_last_word;
        read_tag_q  <= '{partial: read_last_word, wrapped: read_wrap_q};
      end
    end
  end

  assign mul_dense_req_o = '{
          cs: read_issue,
          we: 1'b0,
          addr: read_issue ? read_addr_q : '0,
          wdata: '0
      };

  // three-word window, then the first word again and a zero word after the last read
  always_comb begin
    win_in = '0;
    win_tag_in = '{partial: 1'b0, wrapped: 1'b1};
    if (entry_q.dummy) begin
      win_in = '0;
    end else if (ctrl_branch_step_i <= ctrl_branch_m_i) begin
      win_in = dense_mul_rdata_i;
      win_tag_in = read_tag_q;
    end else if (ctrl_branch_step_i == ctrl_branch_m_i + StepW'(1)) begin
      win_in = head_q;
    end
  end

  assign win_en = seq_mul_en_i && (seq_mul_clear_i || (ctrl_branch_lane_i && ctrl_branch_advance_i
                && (ctrl_branch_step_i != '0) && (ctrl_branch_step_i <= ctrl_branch_m_i + StepW'(2))));
  assign head_en = seq_mul_en_i && (seq_mul_clear_i || (ctrl_branch_lane_i && ctrl_branch_advance_i
                 && (ctrl_branch_step_i == StepW'(1))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
      win_tag_q <= '0;
    end else if (win_en) begin
      win_q <= seq_mul_clear_i ? '0 : {win_in, win_q[2], win_q[1]};
      win_tag_q <= seq_mul_clear_i ? '0 : {win_tag_in, win_tag_q[2], win_tag_q[1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (head_en) begin
      head_q <= seq_mul_clear_i ? '0 : win_in;
    end
  end

  // word rotated by rot
  assign extract_offset = OffsetW'(read_bit_q) + (win_tag_q[0].wrapped ? OffsetW'(ctrl_branch_gap_i) : '0);

  dpk_mul_rot u_rot (
      .win_i           (win_q),
      .first_partial_i (win_tag_q[0].partial),
      .second_partial_i(win_tag_q[1].partial),
      .gap_i           (ctrl_branch_gap_i),
      .offset_i        (extract_offset),
      .word_o          (extract_word)
  );

  // masked one-hot of pos, registered before it meets the data
  assign insert_step = StepW'(entry_q.pos[NW-1:BitW]) + StepW'(ReadInsStep);
  assign onehot = (entry_q.insert && !entry_q.dummy && (ctrl_branch_step_i == insert_step))
                ? (WordW'(1) << entry_q.pos[BitW-1:0]) : '0;

  assign stage_en = seq_mul_en_i && (seq_mul_clear_i || (ctrl_branch_lane_i && ctrl_branch_advance_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_q <= '0;
      out_q <= '0;
    end else if (stage_en) begin
      insert_q <= seq_mul_clear_i ? '0 : (onehot ^ mask_branch_word_i);
      out_q <= seq_mul_clear_i ? '0 : (extract_word ^ insert_q);
    end
  end

  assign branch_wr_word_o = out_q;

endmodule
