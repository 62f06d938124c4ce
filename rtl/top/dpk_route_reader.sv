module dpk_route_reader
  import dpk_pkg::*;
  import dpk_seq_pkg::*;
#(
    parameter int unsigned AddrW  = 5,
    parameter int unsigned CountW = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,
    input logic clear_i,

    input  logic                   start_i,
    input  logic      [ AddrW-1:0] base_i,
    input  logic      [CountW-1:0] words_i,
    input  dpk_pass_e              pass_i,
    input  logic                   grant_i,
    output logic                   done_o,

    // ram read ports, one per share
    output logic             rd_cs0_o,
    output logic             rd_cs1_o,
    output logic [AddrW-1:0] rd_addr_o,
    input  logic [WordW-1:0] rd_data0_i,
    input  logic [WordW-1:0] rd_data1_i,

    output dpk_strm_t out_strm0_o,
    output dpk_strm_t out_strm1_o,
    input  logic      out_ready_i
);

  localparam int unsigned BufDepth = 2;
  localparam int unsigned BufW = 1 + WordW;

  logic [CountW-1:0] issued_q, popped_q;
  logic [AddrW-1:0] addr_q;
  dpk_pass_e pass_q;
  logic busy_q;
  logic inflight_q;
  logic inflight_last_q;

  logic [1:0] buf_count;
  logic buf0_out_valid, buf1_out_valid;
  logic [BufW-1:0] buf0_out, buf1_out;

  logic issue;
  logic pop;
  logic last_issue;
  assign last_issue = (issued_q == words_i - 1'b1);
  assign issue = en_i && busy_q && (issued_q != words_i) && grant_i
      && ((32'(buf_count) + 32'(inflight_q)) < BufDepth) && !clear_i;
  assign pop = en_i && buf0_out_valid && out_ready_i;

  // read requests
  assign rd_cs0_o = issue && (pass_q != PassShare1);
  assign rd_cs1_o = issue && (pass_q != PassShare0);
  assign rd_addr_o = addr_q;

  logic ctl_en;
  assign ctl_en = en_i && (start_i || clear_i || issue || pop || inflight_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      issued_q <= '0;
      popped_q <= '0;
      addr_q <= '0;
      pass_q <= PassBoth;
      inflight_q <= 1'b0;
      inflight_last_q <= 1'b0;
    end else if (ctl_en) begin
      if (clear_i) begin
        busy_q <= 1'b0;
        issued_q <= '0;
        popped_q <= '0;
        addr_q <= '0;
        pass_q <= PassBoth;
        inflight_q <= 1'b0;
        inflight_last_q <= 1'b0;
      end else if (start_i) begin
        busy_q <= words_i != '0;
        issued_q <= '0;
        popped_q <= '0;
        addr_q <= base_i;
        pass_q <= pass_i;
        inflight_q <= 1'b0;
        inflight_last_q <= 1'b0;
      end else begin
        inflight_q <= issue;
        inflight_last_q <= issue && last_issue;
        if (issue) begin
          issued_q <= issued_q + 1'b1;
          addr_q   <= addr_q + 1'b1;
        end
        if (pop) begin
          popped_q <= popped_q + 1'b1;
          if (popped_q == words_i - 1'b1) busy_q <= 1'b0;
        end
      end
    end
  end

  // recombination and share selection, registered in the buffers; each read word is gated by the
  // pass mode and by a read in flight, so the two shares meet in the xor only for public data
  logic take0, take1, recomb;
  logic [WordW-1:0] data0, data1;
  assign recomb = inflight_q && (pass_q == PassRecomb);
  assign take0  = inflight_q && ((pass_q == PassBoth) || (pass_q == PassShare0));
  assign take1  = inflight_q && ((pass_q == PassBoth) || (pass_q == PassShare1));
  assign data0  = take0 ? rd_data0_i : '0;
  assign data1  = take1 ? rd_data1_i : '0;

  logic [WordW-1:0] public0, public1, word0, word1;
  assign public0 = recomb ? rd_data0_i : '0;
  assign public1 = recomb ? rd_data1_i : '0;
  assign word0   = recomb ? (public0 ^ public1) : data0;
  assign word1   = recomb ? '0 : data1;

  // reads are issued only with room in the buffers, and the share-1 buffer moves in lockstep
  // with share 0, so their ready and the second count are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  dpk_fifo #(
      .Depth(BufDepth),
      .Width(BufW)
  ) u_buf0 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (en_i && clear_i),
      .in_valid_i (en_i && inflight_q && !clear_i),
      .in_ready_o (),
      .in_data_i  ({inflight_last_q, word0}),
      .out_valid_o(buf0_out_valid),
      .out_ready_i(pop),
      .out_data_o (buf0_out),
      .count_o    (buf_count)
  );

  dpk_fifo #(
      .Depth(BufDepth),
      .Width(BufW)
  ) u_buf1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (en_i && clear_i),
      .in_valid_i (en_i && inflight_q && !clear_i),
      .in_ready_o (),
      .in_data_i  ({inflight_last_q, word1}),
      .out_valid_o(buf1_out_valid),
      .out_ready_i(pop),
      .out_data_o (buf1_out),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    out_strm0_o = '0;
    out_strm1_o = '0;
    out_strm0_o.valid = en_i && buf0_out_valid;
    out_strm1_o.valid = en_i && buf1_out_valid;
    out_strm0_o.last = buf0_out[WordW];
    out_strm1_o.last = buf1_out[WordW];
    out_strm0_o.strb = '1;
    out_strm1_o.strb = '1;
    out_strm0_o.data = buf0_out[WordW-1:0];
    out_strm1_o.data = buf1_out[WordW-1:0];
  end

  assign done_o = pop && buf0_out[WordW];

endmodule
