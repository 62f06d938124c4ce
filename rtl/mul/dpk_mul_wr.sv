module dpk_mul_wr
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             seq_mul_en_i,
    input  logic                             seq_mul_clear_i,
    input  logic                             ctrl_wr_load_i,
    input  logic                             ctrl_wr_setup_i,
    input  logic                             ctrl_wr_advance_i,
    input  logic            [     StepW-1:0] ctrl_wr_step_i,
    input  logic                             ctrl_wr_first_i,
    input  logic            [WordCountW-1:0] ctrl_wr_m_i,
    input  logic            [      BitW-1:0] ctrl_wr_gap_i,
    input  logic            [        NW-1:0] prep_wr_rot_i,
    input  logic            [     WordW-1:0] branch_wr_word_i,
    output dpk_acc_rd_req_t                  mul_acc_rd_o,
    output dpk_acc_wr_req_t                  mul_acc_wr_o,
    input  logic            [     WordW-1:0] acc_mul_rdata_i
);

  logic [NW-1:0] rot_q;
  logic rot_en;

  logic [StepW-1:0] last_addr;
  logic [StepW-1:0] first_addr;
  logic [AccAddrW-1:0] addr_q;
  logic [AccAddrW-1:0] write_addr_q;
  logic [BitW-1:0] bit_q;
  logic wrap_q;
  logic addr_last;
  logic addr_en;

  logic [2:0][WordW-1:0] win_q;
  logic [2:0] win_partial_q;
  logic [WordW-1:0] head_q;
  logic [WordW-1:0] win_in;
  logic win_partial_in;
  logic win_en;
  logic head_en;
  logic in_window;

  logic [OffsetW-1:0] extract_offset;
  logic [WordW-1:0] extract_word;
  logic [WordW-1:0] tail_mask;
  logic [WordW-1:0] out_q;
  logic out_step;
  logic write_step;
  logic read_step;
  logic out_en;

  // rotation of this chunk
  assign rot_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_wr_load_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q <= '0;
    end else if (rot_en) begin
      rot_q <= seq_mul_clear_i ? '0 : prep_wr_rot_i;
    end
  end

  // window of branch words, then the first word again
  assign in_window = (ctrl_wr_step_i >= StepW'(WriteInStep))
                   && (ctrl_wr_step_i <= ctrl_wr_m_i + StepW'(WriteInStep));

  always_comb begin
    if (ctrl_wr_step_i == ctrl_wr_m_i + StepW'(WriteInStep)) begin
      win_in = head_q;
      win_partial_in = 1'b0;
    end else begin
      win_in = branch_wr_word_i;
      win_partial_in = (ctrl_wr_step_i == ctrl_wr_m_i + StepW'(WriteInStep - 1));
    end
  end

  assign win_en = seq_mul_en_i && (seq_mul_clear_i || (ctrl_wr_advance_i && in_window));
  assign head_en = seq_mul_en_i && (seq_mul_clear_i
                 || (ctrl_wr_advance_i && (ctrl_wr_step_i == StepW'(WriteInStep))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
      win_partial_q <= '0;
    end else if (win_en) begin
      win_q <= seq_mul_clear_i ? '0 : {win_in, win_q[2], win_q[1]};
      win_partial_q <= seq_mul_clear_i ? '0 : {win_partial_in, win_partial_q[2], win_partial_q[1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (head_en) begin
      head_q <= seq_mul_clear_i ? '0 : branch_wr_word_i;
    end
  end

  // rotated accumulator address, starting after the word that takes the first bit
  assign last_addr = ctrl_wr_m_i - StepW'(1);
  assign first_addr = StepW'(rot_q[NW-1:BitW]) + StepW'(1);
  assign addr_last = (StepW'(addr_q) == last_addr);
  assign out_step = ctrl_wr_advance_i && (ctrl_wr_step_i >= StepW'(WriteOutStep))
                  && (ctrl_wr_step_i < ctrl_wr_m_i + StepW'(WriteOutStep));
  assign write_step = ctrl_wr_advance_i && (ctrl_wr_step_i > StepW'(WriteOutStep))
                    && (ctrl_wr_step_i <= ctrl_wr_m_i + StepW'(WriteOutStep));
  assign addr_en = seq_mul_en_i && (seq_mul_clear_i || ctrl_wr_setup_i || out_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      write_addr_q <= '0;
      bit_q <= '0;
      wrap_q <= 1'b0;
    end else if (addr_en) begin
      if (seq_mul_clear_i) begin
        addr_q <= '0;
        write_addr_q <= '0;
        bit_q <= '0;
        wrap_q <= 1'b0;
      end else if (ctrl_wr_setup_i) begin
        addr_q <= (first_addr == ctrl_wr_m_i) ? '0 : AccAddrW'(first_addr);
        bit_q  <= rot_q[BitW-1:0];
        wrap_q <= (first_addr == ctrl_wr_m_i);
      end else begin
        addr_q <= addr_last ? '0 : addr_q + AccAddrW'(1);
        write_addr_q <= addr_q;
        wrap_q <= wrap_q || addr_last;
      end
    end
  end

  // extract, clearing the bits past n in the last word
  assign extract_offset = OffsetW'(2 * WordW) - OffsetW'(bit_q)
                        - (wrap_q ? OffsetW'(ctrl_wr_gap_i) : '0);
  assign tail_mask = addr_last ? ({WordW{1'b1}} >> ctrl_wr_gap_i) : {WordW{1'b1}};

  dpk_mul_rot u_rot (
      .win_i           (win_q),
      .first_partial_i (win_partial_q[0]),
      .second_partial_i(win_partial_q[1]),
      .gap_i           (ctrl_wr_gap_i),
      .offset_i        (extract_offset),
      .word_o          (extract_word)
  );

  assign out_en = seq_mul_en_i && (seq_mul_clear_i || out_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (out_en) begin
      out_q <= seq_mul_clear_i ? '0 : (extract_word & tail_mask);
    end
  end

  // read-modify-write, the first chunk writes over the stale contents
  // ports idle at zero between accesses
  assign read_step = out_step && !ctrl_wr_first_i;
  assign mul_acc_rd_o = '{cs: read_step, addr: read_step ? addr_q : '0};
  assign mul_acc_wr_o = '{
          cs: write_step,
          addr: write_step ? write_addr_q : '0,
          wdata: !write_step ? '0 : ctrl_wr_first_i ? out_q : (out_q ^ acc_mul_rdata_i)
      };

endmodule
