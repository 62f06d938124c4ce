module tb_dpk_route;
  import dpk_pkg::*;
  import dpk_seq_pkg::*;

  localparam int unsigned Timeout = 4000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic expect_eq(input string what, input longint unsigned got,
                           input longint unsigned want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got %0h, expected %0h", what, got, want);
    end
  endtask

  // sequencer side
  dpk_unit_vec_t en;
  logic start, clear, done;
  dpk_route_cfg_t cfg;

  // dma read data, one source per share domain
  dpk_strm_t rd_strm[2];
  logic rd_ready[2];

  // sinks
  logic abs_ready, wr_ready0, wr_ready1;
  dpk_strm_t abs_strm0, abs_strm1, wr_strm0, wr_strm1;
  dpk_dense_req_t dense_req[MaxLanes];
  dpk_scratch_req_t scratch0_req, scratch1_req;

  // unused ports
  dpk_dma_cmd_t unused_cmd;
  logic unused_bit0, unused_bit1, unused_bit2, unused_bit3, unused_bit4, unused_bit5;
  logic [1:0] unused_err0, unused_err1;
  dpk_strm_t unused_strm0, unused_strm1, unused_strm2;
  logic unused_bit6, unused_bit7;
  dpk_coef_req_t unused_coef0, unused_coef1;
  dpk_acc_rd_req_t unused_acc_rd0, unused_acc_rd1;
  dpk_acc_wr_req_t unused_acc_wr0, unused_acc_wr1;
  dpk_ct_req_t unused_ct;
  dpk_dense_req_t no_dense[MaxLanes];

  assign no_dense = '{default: '0};

  dpk_route u_route (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .seq_all_en_i            (en),
      .seq_route_start_i       (start),
      .seq_route_clear_i       (clear),
      .route_seq_done_o        (done),
      .seq_route_cfg_i         (cfg),
      .seq_route_zero_i        (1'b0),
      .seq_route_zero_all_i    (1'b0),
      .seq_route_flush_i       (1'b0),
      .seq_route_zero_addr_i   ('0),
      .host_dma_cmd_valid_i    (1'b0),
      .host_dma_cmd_i          ('0),
      .dma_host_cmd_ready_o    (unused_bit0),
      .dma_host_done_o         (unused_bit1),
      .dma_host_err_o          (unused_err0),
      .seq_dma_cmd_valid_i     (1'b0),
      .seq_dma_cmd_i           ('0),
      .dma_seq_cmd_ready_o     (unused_bit2),
      .dma_seq_done_o          (unused_bit3),
      .dma_seq_err_o           (unused_err1),
      .route_dma_cmd_valid_o   (unused_bit4),
      .route_dma_cmd_o         (unused_cmd),
      .dma_route_cmd_ready_i   (1'b0),
      .dma_route_done_i        (1'b0),
      .dma_route_err_i         (2'b00),
      .dma_rd_strm0_i          (rd_strm[0]),
      .dma_rd_strm1_i          (rd_strm[1]),
      .route_dma_rd_ready0_o   (rd_ready[0]),
      .route_dma_rd_ready1_o   (rd_ready[1]),
      .route_dma_wr_strm0_o    (wr_strm0),
      .route_dma_wr_strm1_o    (wr_strm1),
      .dma_wr_ready0_i         (wr_ready0),
      .dma_wr_ready1_i         (wr_ready1),
      .dma_host_strm_o         (unused_strm0),
      .host_dma_ready_i        (1'b0),
      .host_dma_strm_i         ('0),
      .dma_host_ready_o        (unused_bit5),
      .prng_draw_strm0_i       ('0),
      .prng_draw_strm1_i       ('0),
      .draw_prng_ready_o       (unused_bit6),
      .route_keccak_abs_strm0_o(abs_strm0),
      .route_keccak_abs_strm1_o(abs_strm1),
      .keccak_abs_ready_i      (abs_ready),
      .keccak_sqz_strm0_i      ('0),
      .keccak_sqz_strm1_i      ('0),
      .sqz_ready_o             (unused_bit7),
      .keccak_samp_strm0_o     (unused_strm1),
      .keccak_samp_strm1_o     (unused_strm2),
      .samp_keccak_ready_i     (1'b0),
      .samp_coef0_req_i        ('0),
      .samp_coef1_req_i        ('0),
      .samp_dense_req_i        ('0),
      .mul_coef0_req_i         ('0),
      .mul_coef1_req_i         ('0),
      .mul_dense_req_i         (no_dense),
      .mul_acc0_rd_i           ('0),
      .mul_acc0_wr_i           ('0),
      .mul_acc1_rd_i           ('0),
      .mul_acc1_wr_i           ('0),
      .coef0_req_o             (unused_coef0),
      .coef1_req_o             (unused_coef1),
      .dense_req_o             (dense_req),
      .acc0_rd_o               (unused_acc_rd0),
      .acc0_wr_o               (unused_acc_wr0),
      .acc1_rd_o               (unused_acc_rd1),
      .acc1_wr_o               (unused_acc_wr1),
      .acc0_rdata_i            ('0),
      .acc1_rdata_i            ('0),
      .scratch0_req_o          (scratch0_req),
      .scratch1_req_o          (scratch1_req),
      .scratch0_rdata_i        ('0),
      .scratch1_rdata_i        ('0),
      .ct_req_o                (unused_ct)
  );

  // dma read source: the words of one command, offered with random gaps
  logic [WordW-1:0] rd_words[$];
  int unsigned rd_share;
  logic rd_gap;

  always_comb begin
    rd_strm[0] = '0;
    rd_strm[1] = '0;
    if (rd_words.size() != 0 && !rd_gap) begin
      rd_strm[rd_share].valid = 1'b1;
      rd_strm[rd_share].last  = rd_words.size() == 1;
      rd_strm[rd_share].strb  = '1;
      rd_strm[rd_share].data  = rd_words[0];
    end
  end

  // recorded sink traffic
  byte unsigned absorbed0[$], absorbed1[$];
  logic [WordW-1:0] dense_mem[MaxLanes][int];
  logic [WordW-1:0] scratch_mem[2][int];
  int unsigned dense_writes[MaxLanes];
  int unsigned scratch_writes[2];
  int unsigned stall_percent;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (rd_strm[rd_share].valid && rd_ready[rd_share]) void'(rd_words.pop_front());
      if (rd_strm[1-rd_share].valid) begin
        errors++;
        $error("read data offered on the wrong share");
      end
      if (rd_ready[1-rd_share]) begin
        errors++;
        $error("ready given to the share-%0d read data", 1 - rd_share);
      end
      if (abs_strm0.valid && abs_ready) begin
        for (int b = 0; b < StrbW; b++) begin
          if (abs_strm0.strb[b]) begin
            absorbed0.push_back(abs_strm0.data[8*b+:8]);
            absorbed1.push_back(abs_strm1.data[8*b+:8]);
          end
        end
      end
      for (int lane = 0; lane < MaxLanes; lane++) begin
        if (dense_req[lane].cs && dense_req[lane].we) begin
          dense_mem[lane][dense_req[lane].addr] = dense_req[lane].wdata;
          dense_writes[lane]++;
        end
      end
      if (scratch0_req.cs && scratch0_req.we) begin
        scratch_mem[0][scratch0_req.addr] = scratch0_req.wdata;
        scratch_writes[0]++;
      end
      if (scratch1_req.cs && scratch1_req.we) begin
        scratch_mem[1][scratch1_req.addr] = scratch1_req.wdata;
        scratch_writes[1]++;
      end
    end
    rd_gap <= ($urandom_range(99) < stall_percent);
    abs_ready <= ($urandom_range(99) >= stall_percent);
  end

  task automatic clear_records();
    absorbed0.delete();
    absorbed1.delete();
    for (int lane = 0; lane < MaxLanes; lane++) begin
      dense_mem[lane].delete();
      dense_writes[lane] = 0;
    end
    for (int s = 0; s < 2; s++) begin
      scratch_mem[s].delete();
      scratch_writes[s] = 0;
    end
  endtask

  // one step: the field at a byte offset of a random buffer image, read in whole words
  task automatic run_read(input string name, input int unsigned share, input int unsigned offset,
                          input int unsigned bytes, input logic absorb, input logic dense,
                          input logic scratch, input int unsigned n_tail,
                          input logic [MaxLanes-1:0] lanes, input int unsigned stall);
    byte unsigned image[];
    int unsigned first_word, words, cycles;
    logic [WordW-1:0] word, want;
    clear_records();
    stall_percent = stall;
    first_word = offset / 8;
    words = (offset % 8 + bytes + 7) / 8;
    image = new[8 * (first_word + words)];
    foreach (image[i]) image[i] = 8'($urandom);
    rd_share = share;
    for (int w = 0; w < words; w++) begin
      for (int b = 0; b < 8; b++) word[8*b+:8] = image[8*(first_word+w)+b];
      rd_words.push_back(word);
    end

    cfg = '0;
    cfg.absorb_src = absorb ? SrcDma : SrcNone;
    cfg.scratch_src = scratch ? SrcDma : SrcNone;
    cfg.dma_wr_src = SrcNone;
    cfg.scratch_rd_pass = PassBoth;
    cfg.acc_rd_pass = PassBoth;
    cfg.scratch_wr_base = SlotSeedEk;
    cfg.dense_from_dma = dense;
    cfg.dense_tail = 6'(n_tail);
    cfg.dma_rd_share = 1'(share);
    cfg.lanes = lanes;
    cfg.align_in_offset = 3'(offset % 8);
    cfg.align_out_offset = '0;
    cfg.align_bytes = ByteLenW'(bytes);

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start  = 1'b0;
    cycles = 0;
    while (!done && cycles < Timeout) begin
      @(negedge clk_i);
      cycles++;
    end
    checks++;
    if (!done) begin
      errors++;
      $error("%s: no done within %0d cycles", name, Timeout);
    end
    @(negedge clk_i);
    expect_eq({name, ": read words left"}, rd_words.size(), 0);

    // the absorbed bytes are the field, each share in its own domain
    if (absorb) begin
      expect_eq({name, ": absorbed bytes"}, absorbed0.size(), bytes);
      for (int i = 0; i < bytes && i < absorbed0.size(); i++) begin
        expect_eq({name, ": absorbed share 0"}, absorbed0[i], share == 0 ? image[offset+i] : 0);
        expect_eq({name, ": absorbed share 1"}, absorbed1[i], share == 1 ? image[offset+i] : 0);
      end
    end

    // every active lane holds the field as whole words, bits at and above n cleared
    for (int lane = 0; lane < MaxLanes; lane++) begin
      expect_eq({name, ": dense writes"}, dense_writes[lane],
                (dense && lanes[lane]) ? (bytes + 7) / 8 : 0);
      if (dense && lanes[lane]) begin
        for (int w = 0; w < (bytes + 7) / 8; w++) begin
          for (int b = 0; b < 8; b++)
          want[8*b+:8] = (8 * w + b < bytes) ? image[offset+8*w+b] : 8'h00;
          if (w == (bytes + 7) / 8 - 1 && n_tail != 0) want &= ~({WordW{1'b1}} << n_tail);
          expect_eq({name, ": dense word"}, dense_mem[lane].exists(w) ? dense_mem[lane][w] : 'x,
                    want);
        end
      end
    end

    // the scratch of the read's share holds the field; a share-0 read also clears share 1,
    // a share-1 read leaves share 0 alone
    if (scratch) begin
      expect_eq({name, ": scratch share 0 writes"}, scratch_writes[0],
                share == 0 ? (bytes + 7) / 8 : 0);
      expect_eq({name, ": scratch share 1 writes"}, scratch_writes[1], (bytes + 7) / 8);
      for (int w = 0; w < (bytes + 7) / 8; w++) begin
        for (int b = 0; b < 8; b++)
        want[8*b+:8] = (8 * w + b < bytes) ? image[offset+8*w+b] : 8'h00;
        if (share == 0) begin
          expect_eq({name, ": scratch share 0 word"}, scratch_mem[0][int'(SlotSeedEk)+w], want);
          expect_eq({name, ": scratch share 1 word"}, scratch_mem[1][int'(SlotSeedEk)+w], 0);
        end else begin
          expect_eq({name, ": scratch share 1 word"}, scratch_mem[1][int'(SlotSeedEk)+w], want);
        end
      end
    end
  endtask

  initial begin
    en = '0;
    en[UnitRoute] = 1'b1;
    en[UnitDma] = 1'b1;
    start = 1'b0;
    clear = 1'b0;
    cfg = '0;
    wr_ready0 = 1'b1;
    wr_ready1 = 1'b1;
    rd_share = 0;
    stall_percent = 0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(negedge clk_i);

    // s of ek: absorbed and written into the dense rams on one stream
    run_read("s at offset 0", 0, 0, 25, 1'b1, 1'b1, 1'b0, 200 % 64, 4'b0011, 0);
    run_read("s at offset 37, stalls", 0, 37, 25, 1'b1, 1'b1, 1'b0, 200 % 64, 4'b1111, 40);
    run_read("s of n 17669 at offset 3", 0, 3, 2209, 1'b1, 1'b1, 1'b0, 17669 % 64, 4'b0001, 30);
    run_read("s ending on a word", 0, 13, 16, 1'b1, 1'b1, 1'b0, 0, 4'b1111, 50);

    // seed_ek: absorbed and written into the scratch
    run_read("seed_ek at offset 6", 0, 6, 21, 1'b1, 1'b0, 1'b1, 0, 4'b0001, 30);
    run_read("seed_ek of one byte", 0, 7, 1, 1'b1, 1'b0, 1'b1, 0, 4'b0001, 0);

    // dk share fields into the scratch, each in its own domain
    run_read("dk share 0 field", 0, 41, 32, 1'b0, 1'b0, 1'b1, 0, 4'b0001, 20);
    run_read("dk share 1 field", 1, 41, 32, 1'b0, 1'b0, 1'b1, 0, 4'b0001, 20);
    run_read("share-1 absorb", 1, 2, 19, 1'b1, 1'b0, 1'b0, 0, 4'b0001, 30);

    if (errors == 0 && checks > 0) $display("PASS tb_dpk_route: %0d checks", checks);
    else $fatal(1, "%0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
