module dpk_mul_sweep_fv
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       seq_mul_en_i,
    input logic                                       seq_mul_clear_i,
    input dpk_dense_req_t                             mul_dense_req_o[MaxLanes],
    input logic                                       acc_rd_cs,
    input logic           [  AccAddrW-1:0]            acc_rd_addr,
    input logic                                       acc0_wr_cs,
    input logic           [  AccAddrW-1:0]            acc0_wr_addr,
    input logic                                       acc1_wr_cs,
    input logic           [  AccAddrW-1:0]            acc1_wr_addr,
    input logic           [  MaxLanes-1:0]            ctrl_lane,
    input logic           [WordCountW-1:0]            ctrl_m,
    input logic                                       ctrl_setup,
    input logic                                       ctrl_first,
    input logic                                       ctrl_sweep_end,
    input logic                                       hidden,
    input logic           [  MaxLanes-1:0]            lane_dummy,
    input logic           [           1:0][StepW-1:0] seg_len,
    input logic                                       read_seg,
    input logic                                       acc_rd_seg,
    input logic                                       acc_wr_seg
);

  // A sweep visits each word exactly once when, on every port in use, the accesses of each segment
  // go to consecutive words mod m from the segment's first one, segment A makes L_A of them and
  // segment B makes L_B, with L_A + L_B = m, and B starts L_A words after A. The two runs then
  // cover the m words once between them. Without hiding, B is empty.
  localparam int unsigned Ports = MaxLanes + 2;

  logic restart;
  logic [Ports-1:0] access;
  logic [Ports-1:0] seg;
  logic [Ports-1:0][AccAddrW-1:0] addr;
  logic [Ports-1:0] in_use;
  logic [Ports-1:0][1:0][StepW-1:0] count_q;
  logic [Ports-1:0][1:0][AccAddrW-1:0] first_q;

  function automatic logic [StepW-1:0] add_mod(input logic [StepW-1:0] a, input logic [StepW-1:0] b,
                                               input logic [WordCountW-1:0] m);
    logic [StepW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= (StepW + 1)'(m)) ? StepW'(sum - (StepW + 1)'(m)) : StepW'(sum);
  endfunction

  assign restart = seq_mul_en_i && (ctrl_setup || seq_mul_clear_i);

  // first word of each segment, counting an access made in this cycle
  logic [Ports-1:0][1:0][AccAddrW-1:0] first_now;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int x = 0; x < 2; x++) begin
        first_now[p][x] = (count_q[p][x] == '0 && access[p] && (seg[p] == x)) ? addr[p]
                        : first_q[p][x];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < MaxLanes; r++) begin
      access[r] = mul_dense_req_o[r].cs;
      addr[r] = AccAddrW'(mul_dense_req_o[r].addr);
      in_use[r] = ctrl_lane[r] && !lane_dummy[r];
      seg[r] = read_seg;
    end
    access[MaxLanes] = acc_rd_cs;
    addr[MaxLanes] = acc_rd_addr;
    in_use[MaxLanes] = !ctrl_first;
    seg[MaxLanes] = acc_rd_seg;
    access[MaxLanes+1] = acc0_wr_cs;
    addr[MaxLanes+1] = acc0_wr_addr;
    in_use[MaxLanes+1] = 1'b1;
    seg[MaxLanes+1] = acc_wr_seg;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      first_q <= '0;
    end else if (restart) begin
      count_q <= '0;
      first_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (access[p]) begin
          count_q[p][seg[p]] <= count_q[p][seg[p]] + StepW'(1);
          if (count_q[p][seg[p]] == '0) first_q[p][seg[p]] <= addr[p];
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (hidden || seg_len[1] == '0);
      assert ((StepW + 1)'(seg_len[0]) + (StepW + 1)'(seg_len[1]) == (StepW + 1)'(ctrl_m)
              || seg_len == '0);
      for (int p = 0; p < Ports; p++) begin
        if (access[p]) begin
          assert (in_use[p]);
          assert (StepW'(addr[p]) < StepW'(ctrl_m));
          assert (count_q[p][seg[p]] < seg_len[seg[p]]);
          if (count_q[p][seg[p]] != '0) begin
            assert (StepW'(addr[p]) ==
                    add_mod(StepW'(first_q[p][seg[p]]), count_q[p][seg[p]], ctrl_m));
          end
        end
        if (ctrl_sweep_end) begin
          for (int x = 0; x < 2; x++) begin
            assert (count_q[p][x] + StepW'(access[p] && (seg[p] == x))
                    == (in_use[p] ? seg_len[x] : '0));
          end
          if (in_use[p] && seg_len[1] != '0) begin
            assert (StepW'(first_now[p][1]) ==
                    add_mod(StepW'(first_now[p][0]), seg_len[0], ctrl_m));
          end
        end
      end

      // share 1 writes with share 0
      assert ((acc1_wr_cs == acc0_wr_cs) && (!acc0_wr_cs || (acc1_wr_addr == acc0_wr_addr)));

    end
  end

endmodule
