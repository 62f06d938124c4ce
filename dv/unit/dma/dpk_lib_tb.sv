module dpk_lib_tb;

  localparam int unsigned Benches = 11;

  logic clk, rst_n;
  int unsigned errors[Benches];
  logic [Benches-1:0] done;

  // synchronizers
  logic [2:0] sync_in, sync_out;
  logic rst_raw_n, rst_sync_n;
  int unsigned sync_errors;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // every macro mapping and a flop array of each kind
  dpk_lib_ram_1p_bench #(
      .Depth(1024),
      .Width(64),
      .Banks(4)
  ) u_dense (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[0]),
      .done_o  (done[0])
  );

  dpk_lib_ram_1p_bench #(
      .Depth(2048),
      .Width(64),
      .Banks(8)
  ) u_ct (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[1]),
      .done_o  (done[1])
  );

  dpk_lib_ram_1p_bench #(
      .Depth (512),
      .Width (16),
      .Slices(2)
  ) u_coef (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[2]),
      .done_o  (done[2])
  );

  dpk_lib_ram_1p_bench #(
      .Depth(32),
      .Width(64)
  ) u_scratch (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[3]),
      .done_o  (done[3])
  );

  dpk_lib_ram_1p_bench #(
      .Depth(24),
      .Width(20)
  ) u_odd (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[4]),
      .done_o  (done[4])
  );

  dpk_lib_ram_1r1w_bench #(
      .Depth(1024),
      .Width(64),
      .Banks(16)
  ) u_acc (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[5]),
      .done_o  (done[5])
  );

  dpk_lib_ram_1r1w_bench #(
      .Depth(128),
      .Width(64),
      .Banks(2)
  ) u_read_buffer (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[10]),
      .done_o  (done[10])
  );

  dpk_lib_ram_1r1w_bench #(
      .Depth(64),
      .Width(48)
  ) u_small (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[6]),
      .done_o  (done[6])
  );

  dpk_lib_fifo_bench #(
      .Depth(5),
      .Width(16)
  ) u_fifo_odd (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[7]),
      .done_o  (done[7])
  );

  dpk_lib_fifo_bench #(
      .Depth(16),
      .Width(64)
  ) u_fifo_deep (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[8]),
      .done_o  (done[8])
  );

  dpk_lib_fifo_bench #(
      .Depth(1),
      .Width(8)
  ) u_fifo_one (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[9]),
      .done_o  (done[9])
  );

  dpk_sync2 #(
      .Width(3),
      .ResetValue(3'b101)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (sync_in),
      .q_o   (sync_out)
  );

  dpk_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_sync_n)
  );

  // the synchronizer output is its input two edges earlier
  task automatic check_sync();
    logic [2:0] history[$];
    sync_in = '0;
    for (int i = 0; i < 200; i++) begin
      @(posedge clk);
      #1;
      history.push_back(sync_in);
      if ((history.size() > 1) && (sync_out !== history[history.size()-2])) begin
        $error("sync2 output %b, expected %b", sync_out, history[history.size()-2]);
        sync_errors++;
      end
      sync_in = 3'($urandom);
    end
  endtask

  // reset asserts at once and releases on the second edge after the input
  task automatic check_rst_sync();
    rst_raw_n = 1'b1;
    repeat (3) @(posedge clk);
    #3;
    rst_raw_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0) begin
      $error("reset synchronizer did not assert at once");
      sync_errors++;
    end
    @(posedge clk);
    #2;
    rst_raw_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b0) begin
      $error("reset synchronizer released after one edge");
      sync_errors++;
    end
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b1) begin
      $error("reset synchronizer still asserted after two edges");
      sync_errors++;
    end
  endtask

  initial begin
    int unsigned total;
    sync_errors = 0;
    rst_n = 1'b0;
    rst_raw_n = 1'b0;
    sync_in = '0;
    #1;
    check_rst_sync();
    repeat (3) @(posedge clk);
    #1;
    if (sync_out !== 3'b101) begin
      $error("sync2 reset value %b", sync_out);
      sync_errors++;
    end
    rst_n = 1'b1;
    check_sync();
    wait (&done);
    total = sync_errors;
    foreach (errors[i]) total += errors[i];
    if (total != 0) $fatal(1, "FAIL: %0d errors in the library benches", total);
    $display("PASS dpk_lib: RAM wrappers, macro models, FIFOs and synchronizers");
    $finish;
  end

endmodule
