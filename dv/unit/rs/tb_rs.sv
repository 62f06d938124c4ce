module tb_rs;

  import dpk_pkg::*;

  localparam int unsigned MaxCases = 64;
  localparam int unsigned Timeout = 100000;

  logic clk, rst_n;
  logic en, en_on, en_drop, clear, start, done;
  dpk_rs_cmd_t cmd;
  dpk_param_t  param;
  dpk_sym_t rm_sym0, rm_sym1, enc_sym0, enc_sym1;
  logic rm_ready, enc_ready;
  dpk_strm_t msg_strm0, msg_strm1, out_strm0, out_strm1;
  logic msg_ready, out_ready;
  logic [RandSampW-1:0] prng_rand;
  logic prng_valid, prng_draw;

  dpk_rs dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .seq_rs_en_i       (en),
      .seq_rs_clear_i    (clear),
      .seq_rs_start_i    (start),
      .seq_rs_cmd_i      (cmd),
      .seq_all_param_i   (param),
      .rs_seq_done_o     (done),
      .rm_rs_sym0_i      (rm_sym0),
      .rm_rs_sym1_i      (rm_sym1),
      .rs_rm_ready_o     (rm_ready),
      .rs_rm_sym0_o      (enc_sym0),
      .rs_rm_sym1_o      (enc_sym1),
      .rm_rs_ready_i     (enc_ready),
      .scratch_rs_strm0_i(msg_strm0),
      .scratch_rs_strm1_i(msg_strm1),
      .rs_scratch_ready_o(msg_ready),
      .rs_scratch_strm0_o(out_strm0),
      .rs_scratch_strm1_o(out_strm1),
      .scratch_rs_ready_i(out_ready),
      .prng_rs_rand_i    (prng_rand),
      .prng_rs_valid_i   (prng_valid),
      .rs_prng_draw_o    (prng_draw)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // stimulus of the running case
  int unsigned gaps;
  logic [7:0] in_bytes[128];
  logic [7:0] in_mask[128];
  logic [7:0] expect_bytes[128];
  int in_count, out_count;
  int in_ptr, out_ptr;
  logic feeding;
  logic stall_in, stall_out;
  int errors;
  int port_errors = 0;
  int draws, cycles, advances;
  logic counting;

  // symbols from the reed-muller decoder, both shares together
  always_comb begin
    rm_sym0 = '0;
    rm_sym1 = '0;
    if (feeding && !cmd.mode && !stall_in && in_ptr < in_count) begin
      rm_sym0.valid = 1'b1;
      rm_sym1.valid = 1'b1;
      rm_sym0.last  = (in_ptr == in_count - 1);
      rm_sym1.last  = rm_sym0.last;
      rm_sym0.data  = in_bytes[in_ptr] ^ in_mask[in_ptr];
      rm_sym1.data  = in_mask[in_ptr];
    end
  end

  // message words from the scratch; bytes past k carry junk that must be ignored
  always_comb begin
    msg_strm0 = '0;
    msg_strm1 = '0;
    if (feeding && cmd.mode && !stall_in && 8 * in_ptr < in_count) begin
      msg_strm0.valid = 1'b1;
      msg_strm1.valid = 1'b1;
      msg_strm0.last  = (8 * (in_ptr + 1) >= in_count);
      msg_strm1.last  = msg_strm0.last;
      msg_strm0.strb  = '1;
      msg_strm1.strb  = '1;
      for (int b = 0; b < 8; b++) begin
        msg_strm0.data[8*b+:8] = in_bytes[(8*in_ptr+b)%128] ^ in_mask[(8*in_ptr+b)%128];
        msg_strm1.data[8*b+:8] = in_mask[(8*in_ptr+b)%128];
      end
    end
  end

  // the unit must hold still while its enable is low, except in the cycles of start and clear
  assign en = en_on && !(en_drop && !start && !clear);

  assign enc_ready = !stall_out;
  assign out_ready = !stall_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_in   <= 1'b0;
      stall_out  <= 1'b0;
      en_drop    <= 1'b0;
      prng_valid <= 1'b0;
      prng_rand  <= '0;
    end else begin
      stall_in   <= (gaps != 0) && ($urandom_range(0, 3) == 0);
      stall_out  <= (gaps != 0) && ($urandom_range(0, 3) == 0);
      en_drop    <= (gaps != 0) && ($urandom_range(0, 7) == 0);
      prng_valid <= (gaps == 0) || ($urandom_range(0, 4) != 0);
      for (int b = 0; b < int'(RandSampW); b += 32) prng_rand[b+:32] <= $urandom();
    end
  end

  // input pointer, output checks and counters
  logic case_start;
  logic progress;

  // a cycle in which the unit moved, leaving out its waits on the streams
  assign progress = dut.adv && !((dut.state_q == dpk_rs_pkg::StRecv) && !dut.sym_take)
      && !((dut.state_q == dpk_rs_pkg::StEncIn) && !dut.word_take)
      && !((dut.state_q == dpk_rs_pkg::StOut) && !(out_strm0.valid && out_ready))
      && !((dut.state_q == dpk_rs_pkg::StEncOut) && !(enc_sym0.valid && enc_ready));

  always_ff @(posedge clk) begin
    if (case_start) begin
      in_ptr <= 0;
      out_ptr <= 0;
      cycles <= 0;
      advances <= 0;
      draws <= 0;
    end
    if (rm_sym0.valid && rm_ready) in_ptr <= in_ptr + 1;
    if (msg_strm0.valid && msg_ready) in_ptr <= in_ptr + 1;
    if (prng_draw && !prng_valid) $fatal(1, "FAIL rs: draw without valid randomness");
    if (counting) begin
      cycles <= cycles + 1;
      if (progress) advances <= advances + 1;
      if (prng_draw) draws <= draws + 1;
    end
    if (enc_sym0.valid && enc_ready) begin
      if (out_ptr >= out_count) begin
        $error("symbol %0d past the codeword", out_ptr);
        port_errors++;
      end else if ((enc_sym0.data ^ enc_sym1.data) != expect_bytes[out_ptr]
          || enc_sym0.last != (out_ptr == out_count - 1) || !enc_sym1.valid) begin
        $error("codeword symbol %0d: got %02x last %0d, expected %02x", out_ptr,
               enc_sym0.data ^ enc_sym1.data, enc_sym0.last, expect_bytes[out_ptr]);
        port_errors++;
      end
      out_ptr <= out_ptr + 1;
    end
    if (out_strm0.valid && out_ready) begin
      for (int b = 0; b < 8; b++) begin
        if (8 * out_ptr + b < out_count) begin
          if (!out_strm0.strb[b] || !out_strm1.strb[b]
              || (out_strm0.data[8*b+:8] ^ out_strm1.data[8*b+:8])
                 != expect_bytes[8*out_ptr+b]) begin
            $error("m' byte %0d: got %02x strb %0d, expected %02x", 8 * out_ptr + b,
                   out_strm0.data[8*b+:8] ^ out_strm1.data[8*b+:8], out_strm0.strb[b],
                   expect_bytes[8*out_ptr+b]);
            port_errors++;
          end
        end else if (out_strm0.strb[b] || out_strm1.strb[b]) begin
          $error("m' strobe %0d set past k", 8 * out_ptr + b);
          port_errors++;
        end
      end
      if (out_strm0.last != (8 * (out_ptr + 1) >= out_count) || !out_strm1.valid
          || out_strm1.last != out_strm0.last) begin
        $error("m' word %0d: last %0d", out_ptr, out_strm0.last);
        port_errors++;
      end
      out_ptr <= out_ptr + 1;
    end
  end

  // cycle counts per parameter group, from start to done
  int group_cycles[MaxCases];
  int group_advances[MaxCases];
  int group_draws[MaxCases];

  task automatic run_case(input int fd);
    string name;
    int mode, n1, k, delta, poly, group, n_in, n_out, code;
    logic [7:0] value;
    int waited;
    code = $fscanf(fd, "%s %d %d %d %d %d %d %d %d", name, mode, n1, k, delta, poly, group, n_in,
                   n_out);
    if (code != 9) $fatal(1, "FAIL rs: bad case header (%0d fields)", code);
    param = '0;
    param.n1 = 8'(n1);
    param.k = 8'(k);
    param.delta = 6'(delta);
    param.field_poly = 8'(poly);
    for (int j = 0; j < GenPolyBytes; j++) begin
      code = $fscanf(fd, "%h", value);
      param.gen_poly[8*j+:8] = value;
    end
    for (int j = 0; j < 128; j++) begin
      in_bytes[j] = 8'($urandom());
      in_mask[j]  = 8'($urandom());
    end
    for (int j = 0; j < n_in; j++) begin
      code = $fscanf(fd, "%h", value);
      if (code != 1) $fatal(1, "FAIL rs: short input in %s", name);
      in_bytes[j] = value;
    end
    for (int j = 0; j < n_out; j++) begin
      code = $fscanf(fd, "%h", value);
      if (code != 1) $fatal(1, "FAIL rs: short expectation in %s", name);
      expect_bytes[j] = value;
    end
    in_count  = n_in;
    out_count = n_out;
    cmd.mode  = mode ? RsEncode : RsDecode;
    case_start <= 1'b1;
    @(posedge clk);
    case_start <= 1'b0;
    start <= 1'b1;
    counting <= 1'b1;
    feeding <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    waited = 0;
    while (!done && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    counting <= 1'b0;
    feeding  <= 1'b0;
    if (!done) $fatal(1, "FAIL rs: %s timed out", name);
    @(posedge clk);
    if (out_ptr != (mode ? n_out : (n_out + 7) / 8)) begin
      $error("%s: %0d outputs taken", name, out_ptr);
      errors++;
    end
    $display("%s: n1 %0d delta %0d %s, %0d cycles, %0d advancing, %0d draws", name, n1, delta,
             mode ? "encode" : "decode", cycles, advances, draws);
    if (group_advances[group] < 0) begin
      group_cycles[group] = cycles;
      group_advances[group] = advances;
      group_draws[group] = draws;
    end else if (advances != group_advances[group] || draws != group_draws[group]
        || (gaps == 0 && cycles != group_cycles[group])) begin
      $error("%s: %0d cycles, %0d advancing, %0d draws; earlier case of the set %0d, %0d, %0d",
             name, cycles, advances, draws, group_cycles[group], group_advances[group],
             group_draws[group]);
      errors++;
    end
    // job end
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  initial begin
    string path;
    int fd, cases;
    if (!$value$plusargs("gaps=%d", gaps)) gaps = 0;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "FAIL rs: no +cases");
    for (int g = 0; g < MaxCases; g++) group_advances[g] = -1;
    errors = 0;
    en_on = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    cmd = '0;
    param = '0;
    feeding = 1'b0;
    counting = 1'b0;
    case_start = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    en_on <= 1'b1;
    fd = $fopen({path, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL rs: no case file in %s", path);
    cases = 0;
    while (!$feof(
        fd
    )) begin
      int c;
      c = $fgetc(fd);
      if (c < 0) break;
      void'($ungetc(c, fd));
      if (c == "\n" || c == " ") begin
        c = $fgetc(fd);
        continue;
      end
      run_case(fd);
      cases++;
    end
    $fclose(fd);
    if (cases == 0) $fatal(1, "FAIL rs: no cases run");
    if (errors + port_errors != 0) $fatal(1, "FAIL rs: %0d errors", errors + port_errors);
    $display("PASS rs: %0d cases, gaps %0d", cases, gaps);
    $finish;
  end

endmodule
