module dpk_mul_sweep_fv
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            seq_mul_en_i,
    input logic                                            seq_mul_clear_i,
    input dpk_dense_req_t                                  mul_dense_req_o[MaxLanes],
    input logic                                            acc_rd_cs,
    input logic           [  AccAddrW-1:0]                 acc_rd_addr,
    input logic                                            acc0_wr_cs,
    input logic           [  AccAddrW-1:0]                 acc0_wr_addr,
    input logic                                            acc1_wr_cs,
    input logic           [  AccAddrW-1:0]                 acc1_wr_addr,
    input logic           [  MaxLanes-1:0]                 ctrl_lane,
    input logic           [WordCountW-1:0]                 ctrl_m,
    input logic           [     StepW-1:0]                 ctrl_step,
    input logic                                            ctrl_advance,
    input logic                                            ctrl_setup,
    input logic                                            ctrl_first,
    input logic           [  MaxLanes-1:0]                 lane_dummy,
    input logic                                            sweeping,
    input logic           [  MaxLanes-1:0][DenseAddrW-1:0] lane_next_addr,
    input logic           [  AccAddrW-1:0]                 acc_next_addr,
    input logic           [  AccAddrW-1:0]                 acc_write_addr
);

  // a sweep visits each word exactly once when its k-th access goes to (first + k) mod m
  // and it makes exactly m accesses
  localparam int unsigned Ports = MaxLanes + 2;

  logic sweep_end;
  logic restart;
  logic [Ports-1:0] access;
  logic [Ports-1:0][AccAddrW-1:0] addr;
  logic [Ports-1:0][StepW-1:0] count_q;
  logic [Ports-1:0][AccAddrW-1:0] first_q;
  logic [Ports-1:0][StepW-1:0] expected;
  logic [Ports-1:0] expected_count_end;

  assign sweep_end = ctrl_advance && (ctrl_step == StepW'(ctrl_m) + StepW'(SweepTail - 1));
  assign restart   = seq_mul_en_i && (ctrl_setup || seq_mul_clear_i);

  always_comb begin
    for (int r = 0; r < MaxLanes; r++) begin
      access[r] = mul_dense_req_o[r].cs;
      addr[r] = mul_dense_req_o[r].addr;
      expected_count_end[r] = ctrl_lane[r] && !lane_dummy[r];
    end
    access[MaxLanes] = acc_rd_cs;
    addr[MaxLanes] = acc_rd_addr;
    expected_count_end[MaxLanes] = !ctrl_first;
    access[MaxLanes+1] = acc0_wr_cs;
    addr[MaxLanes+1] = acc0_wr_addr;
    expected_count_end[MaxLanes+1] = 1'b1;
    for (int p = 0; p < Ports; p++) begin
      expected[p] = StepW'(first_q[p]) + count_q[p];
      if (expected[p] >= StepW'(ctrl_m)) expected[p] = expected[p] - StepW'(ctrl_m);
    end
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
          count_q[p] <= count_q[p] + StepW'(1);
          if (count_q[p] == '0) first_q[p] <= addr[p];
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < Ports; p++) begin
        if (access[p]) begin
          assert (count_q[p] < StepW'(ctrl_m));
          assert (StepW'(addr[p]) < StepW'(ctrl_m));
          assert ((count_q[p] == '0) || (StepW'(addr[p]) == expected[p]));
        end
        if (sweep_end) begin
          assert (count_q[p] + StepW'(access[p]) == (expected_count_end[p] ? StepW'(ctrl_m) : '0));
        end
      end

      // share 1 writes with share 0, and a write follows the read of its own word
      assert ((acc1_wr_cs == acc0_wr_cs) && (!acc0_wr_cs || (acc1_wr_addr == acc0_wr_addr)));
      assert (!acc_rd_cs || !ctrl_first);

      // step-by-step form of the same rule, which makes it inductive
      for (int p = 0; p < Ports; p++) begin
        if (count_q[p] != '0) assert (StepW'(first_q[p]) < StepW'(ctrl_m));
      end
      if (sweeping) begin
        for (int r = 0; r < MaxLanes; r++) begin
          if (expected_count_end[r]) begin
            assert (count_q[r] == ((ctrl_step < StepW'(ctrl_m)) ? ctrl_step : StepW'(ctrl_m)));
            assert (StepW'(lane_next_addr[r]) < StepW'(ctrl_m));
            if (count_q[r] != '0 && count_q[r] < StepW'(ctrl_m)) begin
              assert (StepW'(lane_next_addr[r]) == expected[r]);
            end
          end else begin
            assert (count_q[r] == '0);
          end
        end
        assert (ctrl_step <= StepW'(ctrl_m) + StepW'(SweepTail - 1));
        assert (StepW'(acc_next_addr) < StepW'(ctrl_m));
        if (ctrl_step > StepW'(WriteOutStep)) begin
          assert (StepW'(acc_next_addr) == ((StepW'(acc_write_addr) + StepW'(1) == StepW'(ctrl_m))
                  ? '0 : StepW'(acc_write_addr) + StepW'(1)));
        end
        assert (StepW'(acc_write_addr) < StepW'(ctrl_m));
        if (expected_count_end[MaxLanes]) begin
          assert (count_q[MaxLanes] == ((ctrl_step <= StepW'(WriteOutStep)) ? '0
                  : (ctrl_step - StepW'(WriteOutStep) < StepW'(ctrl_m))
                  ? ctrl_step - StepW'(WriteOutStep) : StepW'(ctrl_m)));
          if (count_q[MaxLanes] != '0 && count_q[MaxLanes] < StepW'(ctrl_m)) begin
            assert (StepW'(acc_next_addr) == expected[MaxLanes]);
          end
        end else begin
          assert (count_q[MaxLanes] == '0);
        end
        assert (count_q[MaxLanes+1] == ((ctrl_step <= StepW'(WriteOutStep + 1)) ? '0
                : (ctrl_step - StepW'(WriteOutStep + 1) < StepW'(ctrl_m))
                ? ctrl_step - StepW'(WriteOutStep + 1) : StepW'(ctrl_m)));
        if (count_q[MaxLanes+1] != '0 && count_q[MaxLanes+1] < StepW'(ctrl_m)) begin
          assert (StepW'(acc_write_addr) == expected[MaxLanes+1]);
        end
      end

      cover (sweep_end && ctrl_first);
      cover (sweep_end && !ctrl_first);
    end
  end

endmodule
