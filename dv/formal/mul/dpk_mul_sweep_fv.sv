module dpk_mul_sweep_fv
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
#(
    parameter int unsigned MaxM = 32
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  seq_mul_en_i,
    input logic                                  seq_mul_clear_i,
    input dpk_dense_req_t                        mul_dense_req_o[MaxLanes],
    input logic                                  acc_rd_cs,
    input logic           [  AccAddrW-1:0]       acc_rd_addr,
    input logic                                  acc0_wr_cs,
    input logic           [  AccAddrW-1:0]       acc0_wr_addr,
    input logic                                  acc1_wr_cs,
    input logic           [  AccAddrW-1:0]       acc1_wr_addr,
    input logic           [  MaxLanes-1:0]       ctrl_lane,
    input logic           [WordCountW-1:0]       ctrl_m,
    input logic                                  ctrl_setup,
    input logic                                  ctrl_first,
    input logic                                  ctrl_sweep_end,
    input logic                                  hidden,
    input logic           [  MaxLanes-1:0]       lane_dummy
);

  // a sweep visits each word exactly once when no port touches a word twice and every port in
  // use has touched all m words by the end of the sweep
  localparam int unsigned Ports = MaxLanes + 2;

  logic restart;
  logic [Ports-1:0] access;
  logic [Ports-1:0][AccAddrW-1:0] addr;
  logic [Ports-1:0] in_use;
  logic [Ports-1:0][MaxM-1:0] seen_q;
  logic [MaxM-1:0] all_words;

  assign restart = seq_mul_en_i && (ctrl_setup || seq_mul_clear_i);
  assign all_words = (MaxM'(1) << ctrl_m) - MaxM'(1);

  always_comb begin
    for (int r = 0; r < MaxLanes; r++) begin
      access[r] = mul_dense_req_o[r].cs;
      addr[r] = AccAddrW'(mul_dense_req_o[r].addr);
      in_use[r] = ctrl_lane[r] && !lane_dummy[r];
    end
    access[MaxLanes] = acc_rd_cs;
    addr[MaxLanes] = acc_rd_addr;
    in_use[MaxLanes] = !ctrl_first;
    access[MaxLanes+1] = acc0_wr_cs;
    addr[MaxLanes+1] = acc0_wr_addr;
    in_use[MaxLanes+1] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else if (restart) begin
      seen_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (access[p]) seen_q[p][addr[p][$clog2(MaxM)-1:0]] <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < Ports; p++) begin
        if (access[p]) begin
          assert (in_use[p]);
          assert (StepW'(addr[p]) < StepW'(ctrl_m));
          assert (!seen_q[p][addr[p][$clog2(MaxM)-1:0]]);
        end
        if (ctrl_sweep_end) begin
          assert ((seen_q[p] | (access[p] ? (MaxM'(1) << addr[p][$clog2(MaxM)-1:0]) : '0))
                  == (in_use[p] ? all_words : '0));
        end
      end

      // share 1 writes with share 0
      assert ((acc1_wr_cs == acc0_wr_cs) && (!acc0_wr_cs || (acc1_wr_addr == acc0_wr_addr)));

      cover (ctrl_sweep_end && ctrl_first && hidden);
      cover (ctrl_sweep_end && !ctrl_first && hidden);
      cover (ctrl_sweep_end && !ctrl_first && !hidden);
    end
  end

endmodule
