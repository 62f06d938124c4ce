module dpk_lib_fifo_bench #(
    parameter int unsigned Depth  = 5,
    parameter int unsigned Width  = 16,
    parameter int unsigned Cycles = 6000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output logic        done_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic clear, in_valid, in_ready, out_valid, out_ready;
  logic [Width-1:0] in_data, out_data;
  logic [CountW-1:0] count;
  logic [ Width-1:0] expected[$];
  int unsigned in_pct, out_pct, transfers, streak, best_streak;
  bit cleared;

  dpk_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  task automatic step();
    @(posedge clk_i);
    #1;
  endtask

  // checks the outputs of the current cycle, then applies the next inputs
  // a clear also zeroes every slot, so no old word stays behind
  task automatic check_zeroed();
    for (int unsigned i = 0; i < Depth; i++) begin
      if (u_fifo.slot_q[i] !== '0) begin
        $error("fifo %0d: slot %0d holds %h after a clear", Depth, i, u_fifo.slot_q[i]);
        errors_o++;
      end
    end
  endtask

  task automatic cycle_check();
    bit push, pop;
    if (cleared) check_zeroed();
    cleared = 1'b0;
    push = in_valid && in_ready;
    pop = out_valid && out_ready;
    if (count != CountW'(expected.size())) begin
      $error("fifo %0d: count %0d, expected %0d", Depth, count, expected.size());
      errors_o++;
    end
    if (in_ready != (expected.size() < Depth)) begin
      $error("fifo %0d: in_ready %b with %0d words", Depth, in_ready, expected.size());
      errors_o++;
    end
    if (out_valid != (expected.size() != 0)) begin
      $error("fifo %0d: out_valid %b with %0d words", Depth, out_valid, expected.size());
      errors_o++;
    end
    if (pop) begin
      if (out_data !== expected[0]) begin
        $error("fifo %0d: out %h, expected %h", Depth, out_data, expected[0]);
        errors_o++;
      end
    end
    if (clear) begin
      expected.delete();
      cleared = 1'b1;
    end else begin
      if (pop) void'(expected.pop_front());
      if (push) expected.push_back(in_data);
    end
    if (push && pop) streak++;
    else streak = 0;
    if (streak > best_streak) best_streak = streak;
    transfers += pop ? 1 : 0;
  endtask

  initial begin
    errors_o = 0;
    done_o = 1'b0;
    transfers = 0;
    streak = 0;
    best_streak = 0;
    cleared = 1'b0;
    clear = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    wait (rst_ni);
    step();

    // random phases from mostly filling to mostly draining, with rare clears
    for (int unsigned i = 0; i < Cycles; i++) begin
      if ((i % 500) == 0) begin
        in_pct  = 20 + ($urandom % 80);
        out_pct = 20 + ($urandom % 80);
      end
      in_valid = ($urandom % 100) < in_pct;
      out_ready = ($urandom % 100) < out_pct;
      clear = ($urandom % 400) == 0;
      in_data = Width'($urandom);
      #0;
      cycle_check();
      step();
    end

    // full throughput, one word in and one out every cycle
    clear = 1'b0;
    in_valid = 1'b1;
    out_ready = 1'b1;
    streak = 0;
    best_streak = 0;
    transfers = 0;
    for (int unsigned i = 0; i < 200; i++) begin
      in_data = Width'($urandom);
      #0;
      cycle_check();
      step();
    end
    // in_ready does not look at out_ready, so a single slot moves a word every second cycle
    if ((Depth > 1) && (best_streak < 190)) begin
      $error("fifo %0d: only %0d back-to-back transfers", Depth, best_streak);
      errors_o++;
    end
    if ((Depth == 1) && (transfers < 99)) begin
      $error("fifo 1: %0d transfers in 200 cycles", transfers);
      errors_o++;
    end
    in_valid = 1'b0;
    out_ready = 1'b0;
    done_o = 1'b1;
  end

endmodule
