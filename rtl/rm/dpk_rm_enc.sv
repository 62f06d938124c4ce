module dpk_rm_enc
  import dpk_pkg::*;
  import dpk_rm_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        en_i,
    input  logic                        clear_i,
    input  logic                        start_i,
    input  logic            [      7:0] n1_i,
    input  logic            [      7:0] dup_i,
    input  dpk_sym_t                    sym0_i,
    input  dpk_sym_t                    sym1_i,
    output logic                        sym_ready_o,
    output dpk_acc_rd_req_t             acc0_rd_o,
    output dpk_acc_rd_req_t             acc1_rd_o,
    input  logic            [WordW-1:0] acc0_rdata_i,
    input  logic            [WordW-1:0] acc1_rdata_i,
    output dpk_acc_wr_req_t             acc0_wr_o,
    output dpk_acc_wr_req_t             acc1_wr_o,
    output logic                        done_o
);

  // one symbol at a time, in 2 * rm_dup reads that are written back a cycle later with the half
  // codeword folded in
  logic busy_q, held_q;
  logic [7:0] sym0_q, sym1_q;
  logic [7:0] count_q;
  logic [8:0] word_q;
  logic [AccAddrW-1:0] addr_q;
  logic last_word, last_sym, take, issue;
  logic flop_en;

  assign flop_en = clear_i || en_i;
  assign last_word = (word_q == {dup_i, 1'b0} - 9'd1);
  assign last_sym = (count_q == n1_i - 8'd1);
  assign issue = en_i && busy_q && held_q;
  assign sym_ready_o = en_i && busy_q && (!held_q || last_word) && !(held_q && last_sym);
  assign take = sym_ready_o && sym0_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      held_q  <= 1'b0;
      sym0_q  <= '0;
      sym1_q  <= '0;
      count_q <= '0;
      word_q  <= '0;
      addr_q  <= '0;
    end else if (flop_en) begin
      if (clear_i) begin
        busy_q  <= 1'b0;
        held_q  <= 1'b0;
        sym0_q  <= '0;
        sym1_q  <= '0;
        count_q <= '0;
        word_q  <= '0;
        addr_q  <= '0;
      end else if (start_i) begin
        busy_q  <= 1'b1;
        held_q  <= 1'b0;
        count_q <= '0;
        word_q  <= '0;
        addr_q  <= '0;
      end else begin
        if (issue) begin
          addr_q <= addr_q + 1'b1;
          word_q <= last_word ? '0 : word_q + 1'b1;
          if (last_word) count_q <= count_q + 1'b1;
          if (last_word && last_sym) busy_q <= 1'b0;
        end
        if (take) begin
          held_q <= 1'b1;
          sym0_q <= sym0_i.data;
          sym1_q <= sym1_i.data;
        end else if (issue && last_word) begin
          held_q <= 1'b0;
          sym0_q <= '0;
          sym1_q <= '0;
        end
      end
    end
  end

  // write stage
  logic wr_q;
  logic [AccAddrW-1:0] wr_addr_q;
  logic [7:0] wr_sym0_q, wr_sym1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= 1'b0;
      wr_addr_q <= '0;
      wr_sym0_q <= '0;
      wr_sym1_q <= '0;
    end else if (flop_en) begin
      wr_q <= !clear_i && issue;
      wr_addr_q <= (clear_i || !issue) ? '0 : addr_q;
      wr_sym0_q <= (clear_i || !issue) ? '0 : sym0_q;
      wr_sym1_q <= (clear_i || !issue) ? '0 : sym1_q;
    end
  end

  assign acc0_rd_o = '{cs: issue, addr: issue ? addr_q : '0};
  assign acc1_rd_o = '{cs: issue, addr: issue ? addr_q : '0};
  assign acc0_wr_o = '{
          cs: en_i && wr_q,
          addr: wr_addr_q,
          wdata: wr_q ? acc0_rdata_i ^ encode_half(wr_sym0_q, wr_addr_q[0]) : '0
      };
  assign acc1_wr_o = '{
          cs: en_i && wr_q,
          addr: wr_addr_q,
          wdata: wr_q ? acc1_rdata_i ^ encode_half(wr_sym1_q, wr_addr_q[0]) : '0
      };

  // the last write
  assign done_o = en_i && wr_q && !busy_q;

  logic unused_sym;

  assign unused_sym = ^{sym0_i.last, sym1_i.last, sym1_i.valid};

endmodule
