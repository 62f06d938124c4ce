module dpk_mul_branch
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       seq_mul_en_i,
    input  logic                                       seq_mul_clear_i,
    input  logic                                       ctrl_branch_lane_i,
    input  logic                                       ctrl_branch_load_i,
    input  logic                                       ctrl_branch_setup_i,
    input  dpk_mul_rd_ctl_t                            ctrl_branch_rd_i,
    input  logic            [           1:0][PosW-1:0] ctrl_branch_start_i,
    input  logic            [        NW-1:0]           ctrl_branch_n_i,
    input  logic            [WordCountW-1:0]           ctrl_branch_m_i,
    input  logic            [      BitW-1:0]           ctrl_branch_gap_i,
    input  dpk_mul_entry_t                             prep_branch_entry_i,
    input  logic            [     WordW-1:0]           mask_branch_word_i,
    output dpk_dense_req_t                             mul_dense_req_o,
    input  logic            [     WordW-1:0]           dense_mul_rdata_i,
    output logic            [     WordW-1:0]           branch_wr_word_o
);

  dpk_mul_entry_t entry_q;
  logic [NW-1:0] start_bit_q;
  logic [NW-1:0] start_bit;
  logic entry_en;

  // entry of this chunk and the first source bit of its sweep, (n - rot) mod n
  assign entry_en = seq_mul_en_i && (seq_mul_clear_i || (ctrl_branch_lane_i && ctrl_branch_load_i));
  assign start_bit = (prep_branch_entry_i.rot == '0) ? '0
                   : ctrl_branch_n_i - prep_branch_entry_i.rot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      start_bit_q <= '0;
    end else if (entry_en) begin
      entry_q <= seq_mul_clear_i ? '0 : prep_branch_entry_i;
      start_bit_q <= seq_mul_clear_i ? '0 : start_bit;
    end
  end

  // read address of each segment. The segment of a read is a controller flop, and each segment's
  // own address tells whether it is at the last word, so an address register loads its increment
  // or zero with no compare behind the segment select.
  logic [1:0][DenseAddrW-1:0] read_addr_q;
  logic [1:0] read_wrap_q;
  logic [1:0] read_en;
  logic [1:0][StepW-1:0] setup_sum;
  logic [1:0] last_word;
  dpk_mul_tag_t read_tag_q;
  logic read_issue;
  logic read_last_word;
  logic [DenseAddrW-1:0] read_addr;
  logic [StepW-1:0] last_addr;
  logic tag_en;

  assign read_issue = ctrl_branch_lane_i && ctrl_branch_rd_i.read && !entry_q.dummy;
  assign read_addr = read_addr_q[ctrl_branch_rd_i.read_seg];
  assign last_addr = StepW'(ctrl_branch_m_i) - StepW'(1);
  assign read_last_word = last_word[ctrl_branch_rd_i.read_seg];

  for (genvar x = 0; x < 2; x++) begin : g_read
    assign setup_sum[x] = StepW'(start_bit_q[NW-1:BitW]) + StepW'(ctrl_branch_start_i[x]);
    assign last_word[x] = (StepW'(read_addr_q[x]) == last_addr);
    assign read_en[x] = seq_mul_en_i && (seq_mul_clear_i || (ctrl_branch_lane_i
                      && (ctrl_branch_setup_i || (read_issue && (ctrl_branch_rd_i.read_seg == x)))));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_addr_q[x] <= '0;
        read_wrap_q[x] <= 1'b0;
      end else if (read_en[x]) begin
        if (seq_mul_clear_i) begin
          read_addr_q[x] <= '0;
          read_wrap_q[x] <= 1'b0;
        end else if (ctrl_branch_setup_i) begin
          if (setup_sum[x] >= StepW'(ctrl_branch_m_i)) begin
            read_addr_q[x] <= DenseAddrW'(setup_sum[x] - StepW'(ctrl_branch_m_i));
            read_wrap_q[x] <= 1'b1;
          end else begin
            read_addr_q[x] <= DenseAddrW'(setup_sum[x]);
            read_wrap_q[x] <= 1'b0;
          end
        end else begin
          // the position wrap takes the sweep back to its first source word
          read_addr_q[x] <= last_word[x] ? '0 : read_addr_q[x] + DenseAddrW'(1);
          read_wrap_q[x] <= !ctrl_branch_rd_i.read_pos_last && (read_wrap_q[x] || last_word[x]);
        end
      end
    end
  end

  assign tag_en = seq_mul_en_i && (seq_mul_clear_i || read_issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
    end else if (tag_en) begin
      read_tag_q <= seq_mul_clear_i ? '0 : '{
          partial: read_last_word,
          wrapped: read_wrap_q[ctrl_branch_rd_i.read_seg]
      };
    end
  end

  assign mul_dense_req_o = '{
          cs: read_issue,
          we: 1'b0,
          addr: read_issue ? read_addr : '0,
          wdata: '0
      };

  // head words of each segment, taken from the other segment's first reads
  logic [1:0][1:0][WordW-1:0] head_q;
  dpk_mul_tag_t [1:0][1:0] head_tag_q;
  logic [WordW-1:0] read_word;

  assign read_word = entry_q.dummy ? '0 : dense_mul_rdata_i;

  for (genvar x = 0; x < 2; x++) begin : g_head_seg
    for (genvar h = 0; h < 2; h++) begin : g_head
      logic head_en;

      assign head_en = seq_mul_en_i && (seq_mul_clear_i
                     || (ctrl_branch_lane_i && ctrl_branch_rd_i.capture[x][h]));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_q[x][h] <= '0;
          head_tag_q[x][h] <= '0;
        end else if (head_en) begin
          head_q[x][h] <= seq_mul_clear_i ? '0 : read_word;
          head_tag_q[x][h] <= seq_mul_clear_i ? '0 : read_tag_q;
        end
      end
    end
  end

  // three-word window of each segment
  logic [1:0][2:0][WordW-1:0] win_q;
  dpk_mul_tag_t [1:0][2:0] win_tag_q;
  logic [WordW-1:0] win_in;
  dpk_mul_tag_t win_tag_in;
  dpk_mul_seg_e shift_seg;
  logic shift_index;

  assign shift_seg   = ctrl_branch_rd_i.shift_seg;
  assign shift_index = ctrl_branch_rd_i.shift_index;

  always_comb begin
    if (ctrl_branch_rd_i.shift_head) begin
      win_in = head_q[shift_seg][shift_index];
      win_tag_in = head_tag_q[shift_seg][shift_index];
    end else begin
      win_in = read_word;
      win_tag_in = read_tag_q;
    end
  end

  for (genvar x = 0; x < 2; x++) begin : g_win
    logic win_en;

    assign win_en = seq_mul_en_i && (seq_mul_clear_i || (ctrl_branch_lane_i
                  && ctrl_branch_rd_i.shift && (shift_seg == x)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        win_q[x] <= '0;
        win_tag_q[x] <= '0;
      end else if (win_en) begin
        win_q[x] <= seq_mul_clear_i ? '0 : {win_in, win_q[x][2], win_q[x][1]};
        win_tag_q[x] <= seq_mul_clear_i ? '0 : {win_tag_in, win_tag_q[x][2], win_tag_q[x][1]};
      end
    end
  end

  // word rotated by rot, from the window of the extracting segment
  logic [2:0][WordW-1:0] extract_win;
  dpk_mul_tag_t [2:0] extract_tag;
  logic [OffsetW-1:0] extract_offset;
  logic [WordW-1:0] extract_word;

  assign extract_win = win_q[ctrl_branch_rd_i.extract_seg];
  assign extract_tag = win_tag_q[ctrl_branch_rd_i.extract_seg];
  assign extract_offset = OffsetW'(start_bit_q[BitW-1:0])
                        + (extract_tag[0].wrapped ? OffsetW'(ctrl_branch_gap_i) : '0);

  dpk_mul_rot u_rot (
      .win_i           (extract_win),
      .first_partial_i (extract_tag[0].partial),
      .second_partial_i(extract_tag[1].partial),
      .gap_i           (ctrl_branch_gap_i),
      .offset_i        (extract_offset),
      .word_o          (extract_word)
  );

  // masked one-hot of pos, registered before it meets the data
  logic [WordW-1:0] onehot;
  logic [WordW-1:0] insert_q;
  logic [WordW-1:0] out_q;
  logic stage_en;

  assign onehot = (entry_q.insert && !entry_q.dummy && ctrl_branch_rd_i.insert
                   && (entry_q.pos[NW-1:BitW] == ctrl_branch_rd_i.insert_pos))
                ? (WordW'(1) << entry_q.pos[BitW-1:0]) : '0;

  assign stage_en = seq_mul_en_i && (seq_mul_clear_i || (ctrl_branch_lane_i
                  && ctrl_branch_rd_i.advance));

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

  // the rotation is kept with its entry for the checkers, the sweep uses the start bit; the third
  // window tag is never spliced
  logic unused_tags;
  assign unused_tags = ^{entry_q.rot, extract_tag[2]};

endmodule
