module dpk_mul_wr
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       seq_mul_en_i,
    input  logic                                       seq_mul_clear_i,
    input  logic                                       ctrl_wr_load_i,
    input  logic                                       ctrl_wr_setup_i,
    input  dpk_mul_wr_ctl_t                            ctrl_wr_i,
    input  logic            [           1:0][PosW-1:0] ctrl_wr_start_i,
    input  logic                                       ctrl_wr_first_i,
    input  logic            [WordCountW-1:0]           ctrl_wr_m_i,
    input  logic            [      BitW-1:0]           ctrl_wr_gap_i,
    input  logic            [        NW-1:0]           prep_wr_rot_i,
    input  logic            [     WordW-1:0]           branch_wr_word_i,
    output dpk_acc_rd_req_t                            mul_acc_rd_o,
    output dpk_acc_wr_req_t                            mul_acc_wr_o,
    input  logic            [     WordW-1:0]           acc_mul_rdata_i
);

  logic [NW-1:0] rot_q;
  logic rot_en;

  // rotation of this chunk
  assign rot_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_wr_load_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q <= '0;
    end else if (rot_en) begin
      rot_q <= seq_mul_clear_i ? '0 : prep_wr_rot_i;
    end
  end

  // accumulator address of each segment. Write k goes to word (rot / 64 + 1 + k) mod m, and its
  // offset takes the gap once that address has passed the last word.
  logic [StepW-1:0] base_addr;
  logic first_wrapped;
  logic [1:0][AccAddrW-1:0] addr_q;
  logic [1:0] wrap_q;
  logic [AccAddrW-1:0] write_addr_q;
  logic [AccAddrW-1:0] addr;
  logic addr_last;
  logic write_addr_en;
  dpk_mul_seg_e extract_seg;

  assign base_addr = StepW'(rot_q[NW-1:BitW]) + StepW'(1);
  assign first_wrapped = (base_addr == StepW'(ctrl_wr_m_i));
  assign extract_seg = ctrl_wr_i.extract_seg;
  assign addr = addr_q[extract_seg];
  assign addr_last = (StepW'(addr) == StepW'(ctrl_wr_m_i) - StepW'(1));

  for (genvar x = 0; x < 2; x++) begin : g_addr
    logic [StepW-1:0] setup_sum;
    logic addr_en;

    assign setup_sum = base_addr + StepW'(ctrl_wr_start_i[x]);
    assign addr_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_wr_setup_i
                   || (ctrl_wr_i.extract && (extract_seg == x)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addr_q[x] <= '0;
        wrap_q[x] <= 1'b0;
      end else if (addr_en) begin
        if (seq_mul_clear_i) begin
          addr_q[x] <= '0;
          wrap_q[x] <= 1'b0;
        end else if (ctrl_wr_setup_i) begin
          if (setup_sum >= StepW'(ctrl_wr_m_i)) begin
            addr_q[x] <= AccAddrW'(setup_sum - StepW'(ctrl_wr_m_i));
            wrap_q[x] <= 1'b1;
          end else begin
            addr_q[x] <= AccAddrW'(setup_sum);
            wrap_q[x] <= 1'b0;
          end
        end else begin
          // after write m - 1 the sweep comes back to write 0
          addr_q[x] <= addr_last ? '0 : addr_q[x] + AccAddrW'(1);
          wrap_q[x] <= ctrl_wr_i.extract_last ? first_wrapped : (wrap_q[x] || addr_last);
        end
      end
    end
  end

  assign write_addr_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_wr_i.extract);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
    end else if (write_addr_en) begin
      write_addr_q <= seq_mul_clear_i ? '0 : addr;
    end
  end

  // head words of each segment, taken from the other segment's first branch words
  logic [1:0][1:0][WordW-1:0] head_q;
  logic [1:0][1:0] head_partial_q;

  for (genvar x = 0; x < 2; x++) begin : g_head_seg
    for (genvar h = 0; h < 2; h++) begin : g_head
      logic head_en;

      assign head_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_wr_i.capture[x][h]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_q[x][h] <= '0;
          head_partial_q[x][h] <= 1'b0;
        end else if (head_en) begin
          head_q[x][h] <= seq_mul_clear_i ? '0 : branch_wr_word_i;
          head_partial_q[x][h] <= !seq_mul_clear_i && ctrl_wr_i.shift_partial;
        end
      end
    end
  end

  // window of branch words of each segment
  logic [1:0][2:0][WordW-1:0] win_q;
  logic [1:0][2:0] win_partial_q;
  logic [WordW-1:0] win_in;
  logic win_partial_in;
  dpk_mul_seg_e shift_seg;

  assign shift_seg = ctrl_wr_i.shift_seg;

  always_comb begin
    if (ctrl_wr_i.shift_head) begin
      win_in = head_q[shift_seg][ctrl_wr_i.shift_index];
      win_partial_in = head_partial_q[shift_seg][ctrl_wr_i.shift_index];
    end else begin
      win_in = branch_wr_word_i;
      win_partial_in = ctrl_wr_i.shift_partial;
    end
  end

  for (genvar x = 0; x < 2; x++) begin : g_win
    logic win_en;

    assign win_en = seq_mul_en_i && (seq_mul_clear_i || (ctrl_wr_i.shift && (shift_seg == x)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        win_q[x] <= '0;
        win_partial_q[x] <= '0;
      end else if (win_en) begin
        win_q[x] <= seq_mul_clear_i ? '0 : {win_in, win_q[x][2], win_q[x][1]};
        win_partial_q[x] <= seq_mul_clear_i ? '0 : {win_partial_in, win_partial_q[x][2],
                                                     win_partial_q[x][1]};
      end
    end
  end

  // extract, clearing the bits past n in the last word
  logic [2:0][WordW-1:0] extract_win;
  logic [2:0] extract_partial;
  logic [OffsetW-1:0] extract_offset;
  logic [WordW-1:0] extract_word;
  logic [WordW-1:0] tail_mask;
  logic [WordW-1:0] out_q;
  logic out_en;

  assign extract_win = win_q[extract_seg];
  assign extract_partial = win_partial_q[extract_seg];
  // a partial oldest word (write 0) moves the rest of the window down by the gap as well
  assign extract_offset = OffsetW'(2 * WordW) - OffsetW'(rot_q[BitW-1:0])
                        - (wrap_q[extract_seg] ? OffsetW'(ctrl_wr_gap_i) : '0)
                        - (extract_partial[0] ? OffsetW'(ctrl_wr_gap_i) : '0);
  assign tail_mask = addr_last ? ({WordW{1'b1}} >> ctrl_wr_gap_i) : {WordW{1'b1}};

  dpk_mul_rot u_rot (
      .win_i           (extract_win),
      .first_partial_i (extract_partial[0]),
      .second_partial_i(extract_partial[1]),
      .gap_i           (ctrl_wr_gap_i),
      .offset_i        (extract_offset),
      .word_o          (extract_word)
  );

  assign out_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_wr_i.extract);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (out_en) begin
      out_q <= seq_mul_clear_i ? '0 : (extract_word & tail_mask);
    end
  end

  // read-modify-write, the first chunk writes over the stale contents
  // ports idle at zero between accesses
  logic read_step;

  assign read_step = ctrl_wr_i.extract && !ctrl_wr_first_i;
  assign mul_acc_rd_o = '{cs: read_step, addr: read_step ? addr : '0};
  assign mul_acc_wr_o = '{
          cs: ctrl_wr_i.write,
          addr: ctrl_wr_i.write ? write_addr_q : '0,
          wdata: !ctrl_wr_i.write ? '0 : ctrl_wr_first_i ? out_q : (out_q ^ acc_mul_rdata_i)
      };

  // every control of this stage already carries the advance, and the third word is never spliced
  logic unused_ctl;
  assign unused_ctl = ^{ctrl_wr_i.advance, extract_partial[2]};

endmodule
