module dpk_keccak_tb;

  import dpk_pkg::*;

  localparam int unsigned ImageWords = 1 << 16;
  localparam int unsigned MaxCaseWords = 1 << 12;
  localparam int unsigned FlagPublic = 1;
  localparam int unsigned FlagNoStall = 2;
  localparam int unsigned FlagEndless = 4;
  localparam int unsigned FlagShare1Zero = 8;
  localparam int unsigned FlagAbort = 16;
  localparam int unsigned FlagReset = 32;
  localparam int unsigned FlagDomFirst = 64;
  localparam int unsigned FlagSha3 = 128;
  localparam int unsigned FlagRate72 = 256;
  localparam int unsigned MaxFields = 5;
  localparam int unsigned HeaderWords = 6 + MaxFields;
  localparam int unsigned DrawsPerPermutation = 96;
  // 24 rounds of one linear and four chi cycles, and the last linear step
  localparam longint unsigned PermutationCycles = 121;
  localparam longint unsigned CaseCycleLimit = 100_000;

  logic clk;
  logic rst_n;

  logic force_en;
  logic en_drop;
  logic enable;
  logic clear;
  logic start;
  dpk_keccak_cmd_t cmd;
  logic done;

  dpk_strm_t abs0, abs1;
  logic abs_ready;
  dpk_strm_t sqz0, sqz1;
  logic sqz_ready, sqz_stall;

  logic [RandKeccakW-1:0] rand_bits;
  logic rand_valid, rand_stall;
  logic draw, want;

  // case under test, written by the main process and read by the monitors
  logic [63:0] image[ImageWords];
  logic checking;
  logic no_stall;
  logic case_public;
  logic case_endless;
  int unsigned case_id;
  int unsigned case_expect;
  int unsigned case_out_words;
  int unsigned case_tail;
  int unsigned main_errors;
  logic start_now;
  longint unsigned abs_cycle[MaxCaseWords];
  int unsigned abs_count;

  // monitor results
  longint unsigned cycle;
  int unsigned out_count;
  int unsigned done_count;
  int unsigned draw_count;
  int unsigned share1_nonzero;
  int unsigned monitor_errors;
  longint unsigned out_cycle[MaxCaseWords];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign enable = force_en || (no_stall || !en_drop);
  assign sqz_ready = !(case_endless && out_count >= case_out_words) && (no_stall || !sqz_stall);
  assign rand_valid = no_stall || !rand_stall;

  dpk_keccak dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .seq_keccak_en_i    (enable),
      .seq_keccak_clear_i (clear),
      .seq_keccak_start_i (start),
      .seq_keccak_cmd_i   (cmd),
      .keccak_seq_done_o  (done),
      .abs_strm0_i        (abs0),
      .abs_strm1_i        (abs1),
      .keccak_abs_ready_o (abs_ready),
      .keccak_sqz_strm0_o (sqz0),
      .keccak_sqz_strm1_o (sqz1),
      .sqz_ready_i        (sqz_ready),
      .prng_keccak_rand_i (rand_bits),
      .prng_keccak_valid_i(rand_valid),
      .keccak_prng_draw_o (draw),
      .keccak_prng_want_o (want)
  );

  function automatic logic [63:0] byte_mask(input int unsigned bytes);
    logic [63:0] mask;
    mask = '0;
    for (int i = 0; i < 8; i++) begin
      if (i < bytes) mask[8*i+:8] = 8'hFF;
    end
    return mask;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // random stalls and fresh randomness every cycle
  always @(negedge clk) begin
    en_drop <= $urandom_range(49) == 0;
    sqz_stall <= $urandom_range(3) == 0;
    rand_stall <= $urandom_range(4) == 0;
    for (int i = 0; i < RandKeccakW / 32; i++) begin
      rand_bits[32*i+:32] <= $urandom;
    end
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  // squeeze, randomness and done monitor
  initial begin
    logic [63:0] value, expect_word, mask;
    logic [7:0] expect_strb;
    logic expect_last;
    int unsigned seen_case;

    seen_case = 0;
    out_count = 0;
    done_count = 0;
    draw_count = 0;
    share1_nonzero = 0;
    monitor_errors = 0;
    forever begin
      @(posedge clk);
      if (case_id != seen_case) begin
        seen_case = case_id;
        out_count = 0;
        done_count = 0;
        draw_count = 0;
        share1_nonzero = 0;
      end
      if (checking && draw && !rand_valid) begin
        $error("draw without valid randomness");
        monitor_errors++;
      end
      if (checking && draw) begin
        draw_count++;
      end
      if (checking && done) begin
        done_count++;
      end
      if (checking && sqz0.valid && sqz_ready) begin
        if (out_count >= case_out_words) begin
          $error("extra squeeze word %0d", out_count);
          monitor_errors++;
        end else begin
          expect_last = !case_endless && out_count == case_out_words - 1;
          expect_strb = expect_last && case_tail != 0 ? 8'((1 << case_tail) - 1) : 8'hFF;
          mask = byte_mask(expect_last && case_tail != 0 ? case_tail : 8);
          expect_word = image[case_expect+out_count];
          value = case_public ? sqz0.data : sqz0.data ^ sqz1.data;
          if ((value & mask) != (expect_word & mask) || (value & ~mask) != '0) begin
            $error("word %0d: got %016x expected %016x", out_count, value, expect_word & mask);
            monitor_errors++;
          end
          if (sqz0.strb != expect_strb || sqz1.strb != expect_strb) begin
            $error("word %0d: strb %02x expected %02x", out_count, sqz0.strb, expect_strb);
            monitor_errors++;
          end
          if (sqz0.last != expect_last || sqz1.last != expect_last || !sqz1.valid) begin
            $error("word %0d: framing differs", out_count);
            monitor_errors++;
          end
          if (case_public && sqz1.data != '0) begin
            $error("word %0d: public result with nonzero share 1", out_count);
            monitor_errors++;
          end
          if (!case_public && sqz1.data != '0) begin
            share1_nonzero++;
          end
          out_cycle[out_count] = cycle;
        end
        out_count++;
      end
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // right after a reset the start goes out in the first cycle, so the caller is already at a negedge
  task automatic pulse_start(input dpk_keccak_cmd_t command);
    if (!start_now) begin
      @(negedge clk);
    end
    start_now = 1'b0;
    force_en = 1'b1;
    start = 1'b1;
    cmd = command;
    @(negedge clk);
    force_en = 1'b0;
    start = 1'b0;
    cmd = '0;
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    force_en = 1'b1;
    clear = 1'b1;
    @(negedge clk);
    force_en = 1'b0;
    clear = 1'b0;
  endtask

  // absorb driver, one stream per field, random sharing and garbage past the strobe
  task automatic absorb(input int unsigned base, input int unsigned fields[MaxFields],
                        input int unsigned field_count, input bit share1_zero,
                        input int unsigned stop_after);
    logic [63:0] mask, garbage, strb_bits;
    logic [7:0] strb;
    logic last;
    int unsigned pointer, sent, words, bytes;
    pointer = base;
    sent = 0;
    for (int unsigned field = 0; field < field_count; field++) begin
      bytes = fields[field];
      words = (bytes + 7) / 8;
      for (int unsigned i = 0; i < words && sent < stop_after; i++) begin
        if (!no_stall && $urandom_range(2) == 0) begin
          wait_cycles($urandom_range(1, 4));
        end
        last = i == words - 1;
        strb = last && bytes % 8 != 0 ? 8'((1 << (bytes % 8)) - 1) : 8'hFF;
        strb_bits = byte_mask(last && bytes % 8 != 0 ? bytes % 8 : 8);
        mask = share1_zero ? '0 : random_word();
        garbage = random_word() & ~strb_bits;
        abs0 = '{valid: 1'b1, last: last, strb: strb, data: image[pointer+i] ^ mask ^ garbage};
        abs1 = '{valid: 1'b1, last: last, strb: strb, data: mask};
        do @(posedge clk); while (!abs_ready);
        abs_cycle[abs_count] = cycle;
        abs_count++;
        sent++;
        @(negedge clk);
        abs0 = '0;
        abs1 = '0;
      end
      pointer += words;
    end
  endtask

  task automatic run_case(inout int unsigned pointer, output bit restarted);
    int unsigned flags, bytes, squeeze, out_words, words, permutations, field_count, rate_bytes;
    int unsigned fields[MaxFields];
    logic [7:0] dom;
    longint unsigned started;
    dpk_keccak_cmd_t command;

    flags = int'(image[pointer]);
    bytes = int'(image[pointer+1]);
    dom = image[pointer+2][7:0];
    squeeze = int'(image[pointer+3]);
    out_words = int'(image[pointer+4]);
    field_count = int'(image[pointer+5]);
    words = 0;
    for (int unsigned field = 0; field < MaxFields; field++) begin
      fields[field] = int'(image[pointer+6+field]);
      if (field < field_count) words += (fields[field] + 7) / 8;
    end

    no_stall = (flags & FlagNoStall) != 0;
    case_public = (flags & FlagPublic) != 0;
    case_endless = (flags & FlagEndless) != 0;
    case_expect = pointer + HeaderWords + words;
    case_out_words = out_words;
    case_tail = squeeze % 8;
    abs_count = 0;
    case_id++;

    command.absorb_bytes = ByteLenW'(bytes);
    command.dom = dom;
    command.dom_first = (flags & FlagDomFirst) != 0;
    command.squeeze_bytes = ByteLenW'(squeeze);
    command.public_out = case_public;
    command.sha3 = (flags & FlagSha3) != 0;
    command.rate72 = (flags & FlagRate72) != 0;
    rate_bytes = command.rate72 ? Rate72Bytes : ShakeRateBytes;
    started = cycle;
    pulse_start(command);

    if ((flags & (FlagAbort | FlagReset)) != 0) begin
      absorb(pointer + HeaderWords, fields, field_count, 1'b0, words / 2);
      wait_cycles($urandom_range(150));
      if ((flags & FlagAbort) != 0) begin
        pulse_clear();
      end else begin
        @(negedge clk);
        rst_n = 1'b0;
        wait_cycles(2);
        if (abs_ready || sqz0.valid || draw) begin
          $error("port active in reset");
          main_errors++;
        end
        rst_n = 1'b1;
        start_now = 1'b1;
      end
      if (abs_ready || sqz0.valid || done_count != 0) begin
        $error("unit not idle after clear or reset");
        main_errors++;
      end
    end else begin
      absorb(pointer + HeaderWords, fields, field_count, (flags & FlagShare1Zero) != 0, words);
      if (case_endless) begin
        while (out_count < out_words && cycle - started < CaseCycleLimit) begin
          @(negedge clk);
        end
        wait_cycles(2);
        pulse_clear();
        wait_cycles(3);
        if (done_count != 0 || out_count != out_words) begin
          $error("squeeze until clear: %0d words, %0d done pulses", out_count, done_count);
          main_errors++;
        end
      end else begin
        while (done_count == 0 && cycle - started < CaseCycleLimit) begin
          @(negedge clk);
        end
        wait_cycles(2);
        if (done_count != 1 || out_count != out_words) begin
          $error("case at %0d: %0d of %0d words, %0d done pulses", pointer, out_count, out_words,
                 done_count);
          main_errors++;
        end
      end
      if (!case_public && out_words > 8 && share1_nonzero == 0) begin
        $error("secret result left share 1 empty");
        main_errors++;
      end
    end

    // a case after a reset starts in the first cycle out of reset
    restarted = (flags & FlagReset) != 0;
    // one 800-bit draw per chi cycle, four per round
    permutations = (bytes + 2 + rate_bytes - 1) / rate_bytes
        + (squeeze + rate_bytes - 1) / rate_bytes - 1;
    if ((flags & (FlagAbort | FlagReset | FlagEndless)) == 0 &&
        draw_count != DrawsPerPermutation * permutations) begin
      $error("%0d draws for %0d permutations", draw_count, permutations);
      main_errors++;
    end
    if ((flags & FlagNoStall) != 0) begin
      report_throughput(words, out_words, rate_bytes / 8, command.rate72);
    end
    pointer = case_expect + out_words;
  endtask

  // longest block period of each rate, index 1 for 72 bytes
  longint unsigned absorb_period[2], squeeze_period[2];

  // without stalls a block takes one cycle per lane and the permutation, at either rate
  task automatic report_throughput(input int unsigned words, input int unsigned out_words,
                                   input int unsigned lanes, input bit rate72);
    longint unsigned absorb_cycles, squeeze_cycles, block_cycles;
    absorb_cycles = 0;
    squeeze_cycles = 0;
    block_cycles = longint'(lanes) + PermutationCycles;
    for (int unsigned i = lanes; i < words; i += lanes) begin
      if (abs_cycle[i] - abs_cycle[i-lanes] > absorb_cycles) begin
        absorb_cycles = abs_cycle[i] - abs_cycle[i-lanes];
      end
    end
    for (int unsigned i = lanes; i < out_words; i += lanes) begin
      if (out_cycle[i] - out_cycle[i-lanes] > squeeze_cycles) begin
        squeeze_cycles = out_cycle[i] - out_cycle[i-lanes];
      end
    end
    $display("cycles per %0d-byte block: absorb %0d, squeeze %0d", 8 * lanes, absorb_cycles,
             squeeze_cycles);
    if (absorb_cycles != block_cycles || squeeze_cycles != block_cycles) begin
      $error("block period differs from %0d", block_cycles);
      main_errors++;
    end
    if (absorb_cycles > absorb_period[rate72]) absorb_period[rate72] = absorb_cycles;
    if (squeeze_cycles > squeeze_period[rate72]) squeeze_period[rate72] = squeeze_cycles;
  endtask

  initial begin
    string path;
    int unsigned pointer, cases;
    bit restarted;

    if (!$value$plusargs("cases=%s", path)) begin
      $fatal(1, "no +cases file");
    end
    rst_n = 1'b0;
    force_en = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    cmd = '0;
    abs0 = '0;
    abs1 = '0;
    checking = 1'b0;
    no_stall = 1'b1;
    case_public = 1'b0;
    case_endless = 1'b0;
    case_id = 0;
    case_expect = 0;
    case_out_words = 0;
    case_tail = 0;
    main_errors = 0;
    start_now = 1'b0;
    abs_count = 0;
    absorb_period = '{default: 0};
    squeeze_period = '{default: 0};
    for (int i = 0; i < ImageWords; i++) begin
      image[i] = '0;
    end
    $readmemh(path, image);
    cases = int'(image[0]);
    if (cases == 0) begin
      $fatal(1, "empty case file");
    end

    wait_cycles(3);
    rst_n = 1'b1;
    checking = 1'b1;
    wait_cycles(2);

    pointer = 1;
    for (int unsigned index = 0; index < cases; index++) begin
      run_case(pointer, restarted);
      if (!restarted) begin
        wait_cycles($urandom_range(1, 5));
      end
    end

    if (absorb_period[0] == 0 || absorb_period[1] == 0) begin
      $error("a rate has no throughput case");
      main_errors++;
    end
    if (main_errors + monitor_errors != 0) begin
      $fatal(1, "%0d errors", main_errors + monitor_errors);
    end
    $display("PASS keccak: %0d cases in %0d words, %0d and %0d cycles per block at rates 136 and 72",
             cases, pointer, absorb_period[0], absorb_period[1]);
    $finish;
  end

endmodule
