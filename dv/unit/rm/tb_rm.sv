module tb_rm;

  import dpk_pkg::*;

  localparam int unsigned Timeout = 60000;
  localparam int unsigned MaxSyms = 128;

  logic clk, rst_n;
  logic en, clear, start, done;
  dpk_rm_cmd_t cmd;
  dpk_param_t  param;
  dpk_acc_rd_req_t rd0, rd1;
  dpk_acc_wr_req_t wr0, wr1;
  logic [WordW-1:0] rdata0, rdata1;
  dpk_sym_t out0, out1, in0, in1;
  logic out_ready, in_ready;
  logic [RandSampW-1:0] prng_rand;
  logic prng_valid, prng_draw;

  dpk_rm dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .seq_rm_en_i    (en),
      .seq_rm_clear_i (clear),
      .seq_rm_start_i (start),
      .seq_rm_cmd_i   (cmd),
      .seq_all_param_i(param),
      .rm_seq_done_o  (done),
      .rm_acc0_rd_o   (rd0),
      .rm_acc1_rd_o   (rd1),
      .acc0_rm_rdata_i(rdata0),
      .acc1_rm_rdata_i(rdata1),
      .rm_acc0_wr_o   (wr0),
      .rm_acc1_wr_o   (wr1),
      .rm_rs_sym0_o   (out0),
      .rm_rs_sym1_o   (out1),
      .rs_rm_ready_i  (out_ready),
      .rs_rm_sym0_i   (in0),
      .rs_rm_sym1_i   (in1),
      .rm_rs_ready_o  (in_ready),
      .prng_rm_rand_i (prng_rand),
      .prng_rm_valid_i(prng_valid),
      .rm_prng_draw_o (prng_draw)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // accumulator rams, one per share, read data held until the next read
  logic [WordW-1:0] acc0_mem[AccDepth];
  logic [WordW-1:0] acc1_mem[AccDepth];
  logic [WordW-1:0] load0_mem[AccDepth];
  logic [WordW-1:0] load1_mem[AccDepth];
  logic preload;

  always_ff @(posedge clk) begin
    if (preload) begin
      for (int j = 0; j < int'(AccDepth); j++) begin
        acc0_mem[j] <= load0_mem[j];
        acc1_mem[j] <= load1_mem[j];
      end
    end else begin
      if (wr0.cs) acc0_mem[wr0.addr] <= wr0.wdata;
      if (wr1.cs) acc1_mem[wr1.addr] <= wr1.wdata;
    end
    if (rd0.cs) rdata0 <= acc0_mem[rd0.addr];
    if (rd1.cs) rdata1 <= acc1_mem[rd1.addr];
  end

  // gaps in the randomness, the symbol consumer, the symbol producer and the enable
  int unsigned rand_gap, ready_gap, sym_gap, en_gap;
  logic en_hold;

  function automatic logic gap_draw(input int unsigned gap);
    return (gap != 0) && ($urandom_range(0, gap - 1) == 0);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prng_valid <= 1'b0;
      prng_rand <= '0;
      out_ready <= 1'b0;
      en_hold <= 1'b0;
    end else begin
      prng_valid <= !gap_draw(rand_gap);
      for (int k = 0; k < int'(RandSampW); k += 32) prng_rand[k+:32] <= $urandom();
      out_ready <= !gap_draw(ready_gap);
      en_hold   <= gap_draw(en_gap);
    end
  end

  // symbols to encode, share 1 a fresh mask per symbol
  logic [7:0] sym_mem [MaxSyms];
  logic [7:0] sym_mask[MaxSyms];
  int unsigned sym_ptr, sym_count;
  logic sym_on, sym_gap_q;

  always_comb begin
    in0 = '0;
    in1 = '0;
    if (sym_on && !sym_gap_q && sym_ptr < sym_count) begin
      in0.valid = 1'b1;
      in1.valid = 1'b1;
      in0.last  = (sym_ptr == sym_count - 1);
      in1.last  = in0.last;
      in0.data  = sym_mem[sym_ptr] ^ sym_mask[sym_ptr];
      in1.data  = sym_mask[sym_ptr];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_ptr   <= 0;
      sym_gap_q <= 1'b0;
    end else begin
      if (!sym_on) sym_ptr <= 0;
      else if (in0.valid && in_ready) sym_ptr <= sym_ptr + 1;
      if (!in0.valid || in_ready) sym_gap_q <= gap_draw(sym_gap);
    end
  end

  // monitors: draws, reads, writes and decoded symbols of the running case
  logic [7:0] expect_sym[MaxSyms];
  int unsigned draws, advances, cycles, out_count, rd_count, wr_count, errors;
  logic monitor_on, decode_case;
  int unsigned word_limit;

  logic count_reset;

  always_ff @(posedge clk) begin
    if (count_reset) begin
      draws <= 0;
      advances <= 0;
      cycles <= 0;
      out_count <= 0;
      rd_count <= 0;
      wr_count <= 0;
      errors <= 0;
    end else if (rst_n && monitor_on) begin
      cycles <= cycles + 1;
      if (prng_draw) draws <= draws + 1;
      if (dut.adv) advances <= advances + 1;
      if (prng_draw && !prng_valid) $fatal(1, "FAIL rm: draw without valid randomness");
      if (prng_draw && !decode_case) $fatal(1, "FAIL rm: the encoder drew randomness");
      if (rd0.cs != rd1.cs || rd0.addr != rd1.addr) $fatal(1, "FAIL rm: reads out of step");
      if (wr0.cs != wr1.cs || wr0.addr != wr1.addr) $fatal(1, "FAIL rm: writes out of step");
      if (rd0.cs) begin
        if (int'(rd0.addr) != rd_count || rd_count >= word_limit)
          $fatal(1, "FAIL rm: read %0d at word %0d", rd_count, rd0.addr);
        rd_count <= rd_count + 1;
      end
      if (wr0.cs) begin
        if (decode_case) $fatal(1, "FAIL rm: decoder wrote the accumulator");
        if (int'(wr0.addr) != wr_count || wr_count >= word_limit)
          $fatal(1, "FAIL rm: write %0d at word %0d", wr_count, wr0.addr);
        wr_count <= wr_count + 1;
      end
      if (out0.valid != out1.valid || out0.last != out1.last)
        $fatal(1, "FAIL rm: symbol shares out of step");
      if (out0.valid && !decode_case) $fatal(1, "FAIL rm: encoder offered a symbol");
      if (out0.valid && out_ready) begin
        if ((out0.data ^ out1.data) !== expect_sym[out_count]) begin
          $display("symbol %0d: got %02x expected %02x", out_count, out0.data ^ out1.data,
                   expect_sym[out_count]);
          errors <= errors + 1;
        end
        if (out0.last != (out_count == sym_count - 1)) begin
          $display("symbol %0d: last flag %0b", out_count, out0.last);
          errors <= errors + 1;
        end
        out_count <= out_count + 1;
      end
    end
  end

  // the enable drops for single cycles in the gap runs, never under a start or a clear
  assign en = rst_n && !(monitor_on && en_hold && !start && !clear);

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // draws, advancing cycles and, without gaps, total cycles must depend on the sizes alone
  int unsigned draws_of [string];
  int unsigned advances_of[string];
  int unsigned cycles_of[string];

  task automatic run_case(input string dir, input string name, input int abort_at);
    int fd, code;
    int unsigned mode_code, dup, n1, words;
    bit is_encode;
    logic [WordW-1:0] expect_acc[AccDepth];
    logic [WordW-1:0] value[AccDepth];
    string key;
    int case_errors;
    int abort_after;
    fd = $fopen({dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL rm: no case file in %s", dir);
    code = $fscanf(fd, "%d %d %d", mode_code, dup, n1);
    $fclose(fd);
    if (code != 3) $fatal(1, "FAIL rm: bad case file in %s", dir);
    is_encode = (mode_code != 0);
    $readmemh({dir, "/acc.hex"}, value);
    $readmemh({dir, "/expect_acc.hex"}, expect_acc);
    $readmemh({dir, "/sym.hex"}, sym_mem);
    $readmemh({dir, "/expect_sym.hex"}, expect_sym);
    words = 2 * n1 * dup;
    abort_after = abort_at;

    // fresh shares of the vector and of the symbols
    for (int j = 0; j < int'(AccDepth); j++) begin
      logic [WordW-1:0] mask;
      mask = {$urandom(), $urandom()};
      load0_mem[j] = value[j] ^ mask;
      load1_mem[j] = mask;
    end
    for (int j = 0; j < int'(MaxSyms); j++) sym_mask[j] = 8'($urandom());

    param = '0;
    param.n1 = 8'(n1);
    param.rm_dup = 8'(dup);
    param.l = NW'(n1 * dup * 128);
    param.l_words = WordCountW'(words);
    cmd.mode = is_encode ? RmEncode : RmDecode;
    decode_case = !is_encode;
    sym_count = n1;
    word_limit = words;
    @(negedge clk);
    preload = 1'b1;
    count_reset = 1'b1;
    @(negedge clk);
    preload = 1'b0;
    count_reset = 1'b0;

    @(negedge clk);
    start = 1'b1;
    monitor_on = 1'b1;
    sym_on = is_encode;
    @(negedge clk);
    start = 1'b0;
    if (done) $fatal(1, "FAIL rm: done right after start");

    if (abort_after != 0) begin
      if (abort_after < 0) abort_after = $urandom_range(2, is_encode ? words : 136 * n1);
      repeat (abort_after) @(negedge clk);
      if (done) $fatal(1, "FAIL rm %s: finished before the abort", name);
      monitor_on = 1'b0;
      sym_on = 1'b0;
      pulse(clear);
      @(negedge clk);
      $display("%s: aborted after %0d cycles, %0d symbols out", name, abort_after, out_count);
      return;
    end

    fork
      begin
        wait (done);
      end
      begin
        repeat (Timeout) @(negedge clk);
        $fatal(1, "FAIL rm %s: no done after %0d cycles", name, Timeout);
      end
    join_any
    disable fork;
    @(negedge clk);
    if (!done) $fatal(1, "FAIL rm %s: done did not hold", name);
    monitor_on = 1'b0;
    sym_on = 1'b0;

    case_errors = errors;
    if (rd_count != words) begin
      $display("%s: %0d reads, expected %0d", name, rd_count, words);
      case_errors++;
    end
    if (is_encode) begin
      if (wr_count != words) begin
        $display("%s: %0d writes, expected %0d", name, wr_count, words);
        case_errors++;
      end
      if (sym_ptr != n1) begin
        $display("%s: %0d symbols taken, expected %0d", name, sym_ptr, n1);
        case_errors++;
      end
    end else if (out_count != n1) begin
      $display("%s: %0d symbols out, expected %0d", name, out_count, n1);
      case_errors++;
    end
    for (int j = 0; j < int'(AccDepth); j++) begin
      if ((acc0_mem[j] ^ acc1_mem[j]) !== expect_acc[j]) begin
        if (case_errors < 10)
          $display(
              "%s: word %0d is %016x, expected %016x",
              name,
              j,
              acc0_mem[j] ^ acc1_mem[j],
              expect_acc[j]
          );
        case_errors++;
      end
    end

    key = $sformatf("%0d_%0d_%0d", is_encode, dup, n1);
    if (!is_encode) begin
      if (draws_of.exists(key) && draws_of[key] != draws) begin
        $display("%s: %0d draws, an earlier case had %0d", name, draws, draws_of[key]);
        case_errors++;
      end
      if (advances_of.exists(key) && advances_of[key] != advances) begin
        $display("%s: %0d advancing cycles, an earlier case had %0d", name, advances,
                 advances_of[key]);
        case_errors++;
      end
      if (draws > advances) begin
        $display("%s: %0d draws in %0d advancing cycles", name, draws, advances);
        case_errors++;
      end
      draws_of[key] = draws;
      advances_of[key] = advances;
    end
    if (rand_gap == 0 && ready_gap == 0 && sym_gap == 0 && en_gap == 0) begin
      if (cycles_of.exists(key) && cycles_of[key] != cycles) begin
        $display("%s: %0d cycles, an earlier case had %0d", name, cycles, cycles_of[key]);
        case_errors++;
      end
      cycles_of[key] = cycles;
    end

    // clear, after which every output and register is zero
    pulse(clear);
    @(negedge clk);
    if (done || rd0.cs || wr0.cs || out0.valid || out0.data != '0 || out1.data != '0 || prng_draw)
    begin
      $display("%s: outputs not quiet after clear", name);
      case_errors++;
    end

    $display("%s: rm_dup %0d n1 %0d, %0d cycles, %0d advancing, %0d draws, %0d errors", name, dup,
             n1, cycles, advances, draws, case_errors);
    if (case_errors != 0) $fatal(1, "FAIL rm %s", name);
  endtask

  initial begin
    string dir, name;
    int fd;
    if (!$value$plusargs("cases=%s", dir)) $fatal(1, "FAIL rm: no +cases");
    if (!$value$plusargs("rand_gap=%d", rand_gap)) rand_gap = 0;
    if (!$value$plusargs("ready_gap=%d", ready_gap)) ready_gap = 0;
    if (!$value$plusargs("sym_gap=%d", sym_gap)) sym_gap = 0;
    if (!$value$plusargs("en_gap=%d", en_gap)) en_gap = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    cmd = '0;
    param = '0;
    monitor_on = 1'b0;
    preload = 1'b0;
    count_reset = 1'b0;
    decode_case = 1'b1;
    sym_on = 1'b0;
    sym_count = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fd = $fopen({dir, "/list.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL rm: no case list in %s", dir);
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      // every case is first aborted part way, and must then run clean
      run_case({dir, "/", name}, name, -1);
      run_case({dir, "/", name}, name, 0);
    end
    $fclose(fd);
    $display("PASS tb_rm");
    $finish;
  end

endmodule
