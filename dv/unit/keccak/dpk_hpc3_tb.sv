module dpk_hpc3_tb;

  localparam int unsigned Width = 3;
  localparam int unsigned RandomRounds = 2000;

  logic clk;
  logic rst_n;
  logic en, clear;
  logic [Width-1:0] a0, a1, b0, b1, q0, q1;
  logic [2*Width-1:0] rand_bits;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dpk_hpc3_and #(
      .Width(Width)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .en_i   (en),
      .clear_i(clear),
      .a0_i   (a0),
      .a1_i   (a1),
      .b0_i   (b0),
      .b1_i   (b1),
      .rand_i (rand_bits),
      .q0_o   (q0),
      .q1_o   (q1)
  );

  // one loaded product on bit 0, the other bits random
  task automatic load(input logic [5:0] inputs);
    @(negedge clk);
    en = 1'b1;
    a0 = Width'($urandom);
    a1 = Width'($urandom);
    b0 = Width'($urandom);
    b1 = Width'($urandom);
    rand_bits = (2 * Width)'($urandom);
    {a0[0], a1[0], b0[0], b1[0], rand_bits[1:0]} = inputs;
    @(negedge clk);
    en = 1'b0;
    if ((q0 ^ q1) != ((a0 ^ a1) & (b0 ^ b1))) begin
      $error("product wrong for inputs %06b", inputs);
      errors++;
    end
  endtask

  initial begin
    int unsigned ones[6];
    logic [Width-1:0] held0, held1;

    rst_n = 1'b0;
    en = 1'b0;
    clear = 1'b0;
    a0 = '0;
    a1 = '0;
    b0 = '0;
    b1 = '0;
    rand_bits = '0;
    errors = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // every sharing: the product is right and each share is balanced over the two fresh bits
    for (int unsigned shares = 0; shares < 16; shares++) begin
      ones = '{default: 0};
      for (int unsigned fresh = 0; fresh < 4; fresh++) begin
        load(6'({shares[3:0], fresh[1:0]}));
        ones[0] += 32'(q0[0]);
        ones[1] += 32'(q1[0]);
        ones[2] += 32'(dut.cross0_q[0]);
        ones[3] += 32'(dut.cross1_q[0]);
        ones[4] += 32'(dut.blind0_q[0]);
        ones[5] += 32'(dut.blind1_q[0]);
      end
      foreach (ones[i]) begin
        if (ones[i] != 2) begin
          $error("sharing %04b: term %0d not balanced over the fresh bits", shares, i);
          errors++;
        end
      end
    end

    // random products on every bit position
    for (int unsigned round = 0; round < RandomRounds; round++) begin
      load(6'($urandom));
    end

    // disabled gadget holds its outputs while its inputs move
    held0 = q0;
    held1 = q1;
    repeat (20) begin
      @(negedge clk);
      a0 = Width'($urandom);
      b1 = Width'($urandom);
      rand_bits = (2 * Width)'($urandom);
      if (q0 != held0 || q1 != held1) begin
        $error("outputs moved while disabled");
        errors++;
      end
    end

    // clear
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    if (q0 != '0 || q1 != '0) begin
      $error("clear left a nonzero share");
      errors++;
    end

    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS hpc3: every sharing and fresh pair, %0d random products", RandomRounds);
    $finish;
  end

endmodule
