module tb_dpk_route;
  import dpk_pkg::*;
  import dpk_seq_pkg::*;

  localparam int unsigned Timeout = 4000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  int unsigned checks = 0;
  int unsigned stall_percent = 0;
  int unsigned errors = 0;

  task automatic expect_eq(input string what, input longint unsigned got,
                           input longint unsigned want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got %0h, expected %0h", what, got, want);
    end
  endtask

  // ram requests and streams are wider than 64 bits
  task automatic expect_wide(input string what, input logic [127:0] got, input logic [127:0] want);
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

  // host side of the dma, and flush and zero
  logic flush, zero, zero_all;
  logic [CtAddrW-1:0] zero_addr;
  logic host_cmd_valid, host_cmd_ready, host_done, host_ready, host_wr_ready;
  logic dma_cmd_valid, dma_cmd_ready, dma_done;
  dpk_dma_cmd_t host_cmd, dma_cmd;
  dpk_strm_t host_strm, host_rd_strm;

  // squeeze, draw and reed-solomon words into the scratch, one source at a time
  typedef enum int unsigned {
    SinkKeccak,
    SinkDraw,
    SinkRs
  } sink_e;
  dpk_strm_t src_strm[2];
  logic [2:0] sink_ready;
  logic [WordW-1:0] src_words[2][$];
  sink_e src_sink;
  logic src_gap;

  // ram requests of the units and of the route
  dpk_coef_req_t samp_coef_req[2], mul_coef_req[2], coef_req[2];
  dpk_dense_req_t samp_dense_req, mul_dense_req[MaxLanes];
  dpk_acc_rd_req_t mul_acc_rd[2], rm_acc_rd[2], acc_rd[2];
  dpk_acc_wr_req_t mul_acc_wr[2], rm_acc_wr[2], acc_wr[2];
  dpk_ct_req_t ct_req;
  logic [WordW-1:0] scratch_rdata[2], acc_rdata[2], ct_rdata;

  // unused ports
  logic unused_bit2, unused_bit3;
  logic [1:0] unused_err0, unused_err1;
  dpk_strm_t unused_strm1, unused_strm2;

  // streams into the compare unit and the reed-solomon encoder
  dpk_strm_t rs_strm[2], acc_cmp_strm[2], scratch_cmp_strm[2], ct_cmp_strm, keccak_cmp_strm[2];
  logic rs_ready, cmp_acc_ready, cmp_scratch_ready, cmp_ct_ready, cmp_keccak_ready;
  logic [WordW-1:0] rs_got[2][$], acc_cmp_got[2][$], scratch_cmp_got[2][$], ct_cmp_got[$];
  logic [WordW-1:0] keccak_cmp_got[2][$];
  logic [StrbW-1:0] acc_cmp_last_strb;

  // key words out of the compare unit, one share per step
  dpk_strm_t cmp_wr_strm[2];
  logic wr_cmp_ready;
  logic [WordW-1:0] cmp_wr_words[$];
  int unsigned cmp_wr_share;
  logic cmp_wr_gap;

  dpk_route u_route (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .seq_all_en_i            (en),
      .seq_route_start_i       (start),
      .seq_route_clear_i       (clear),
      .route_seq_done_o        (done),
      .seq_route_cfg_i         (cfg),
      .seq_route_zero_i        (zero),
      .seq_route_zero_all_i    (zero_all),
      .seq_route_flush_i       (flush),
      .seq_route_zero_addr_i   (zero_addr),
      .host_dma_cmd_valid_i    (host_cmd_valid),
      .host_dma_cmd_i          (host_cmd),
      .dma_host_cmd_ready_o    (host_cmd_ready),
      .dma_host_done_o         (host_done),
      .dma_host_err_o          (unused_err0),
      .seq_dma_cmd_valid_i     (1'b0),
      .seq_dma_cmd_i           ('0),
      .dma_seq_cmd_ready_o     (unused_bit2),
      .dma_seq_done_o          (unused_bit3),
      .dma_seq_err_o           (unused_err1),
      .route_dma_cmd_valid_o   (dma_cmd_valid),
      .route_dma_cmd_o         (dma_cmd),
      .dma_route_cmd_ready_i   (dma_cmd_ready),
      .dma_route_done_i        (dma_done),
      .dma_route_err_i         (2'b00),
      .dma_rd_strm0_i          (rd_strm[0]),
      .dma_rd_strm1_i          (rd_strm[1]),
      .route_dma_rd_ready0_o   (rd_ready[0]),
      .route_dma_rd_ready1_o   (rd_ready[1]),
      .route_dma_wr_strm0_o    (wr_strm0),
      .route_dma_wr_strm1_o    (wr_strm1),
      .dma_wr_ready0_i         (wr_ready0),
      .dma_wr_ready1_i         (wr_ready1),
      .dma_host_strm_o         (host_rd_strm),
      .host_dma_ready_i        (host_ready),
      .host_dma_strm_i         (host_strm),
      .dma_host_ready_o        (host_wr_ready),
      .prng_draw_strm0_i       (src_strm[0]),
      .prng_draw_strm1_i       (src_strm[1]),
      .draw_prng_ready_o       (sink_ready[SinkDraw]),
      .route_keccak_abs_strm0_o(abs_strm0),
      .route_keccak_abs_strm1_o(abs_strm1),
      .keccak_abs_ready_i      (abs_ready),
      .keccak_sqz_strm0_i      (src_strm[0]),
      .keccak_sqz_strm1_i      (src_strm[1]),
      .sqz_ready_o             (sink_ready[SinkKeccak]),
      .keccak_samp_strm0_o     (unused_strm1),
      .keccak_samp_strm1_o     (unused_strm2),
      .samp_keccak_ready_i     (1'b0),
      .samp_coef0_req_i        (samp_coef_req[0]),
      .samp_coef1_req_i        (samp_coef_req[1]),
      .samp_dense_req_i        (samp_dense_req),
      .mul_coef0_req_i         (mul_coef_req[0]),
      .mul_coef1_req_i         (mul_coef_req[1]),
      .mul_dense_req_i         (mul_dense_req),
      .mul_acc0_rd_i           (mul_acc_rd[0]),
      .mul_acc0_wr_i           (mul_acc_wr[0]),
      .mul_acc1_rd_i           (mul_acc_rd[1]),
      .mul_acc1_wr_i           (mul_acc_wr[1]),
      .rm_acc0_rd_i            (rm_acc_rd[0]),
      .rm_acc0_wr_i            (rm_acc_wr[0]),
      .rm_acc1_rd_i            (rm_acc_rd[1]),
      .rm_acc1_wr_i            (rm_acc_wr[1]),
      .scratch_rs_strm0_o      (rs_strm[0]),
      .scratch_rs_strm1_o      (rs_strm[1]),
      .rs_scratch_ready_i      (rs_ready),
      .rs_scratch_strm0_i      (src_strm[0]),
      .rs_scratch_strm1_i      (src_strm[1]),
      .scratch_rs_ready_o      (sink_ready[SinkRs]),
      .acc_cmp_strm0_o         (acc_cmp_strm[0]),
      .acc_cmp_strm1_o         (acc_cmp_strm[1]),
      .cmp_acc_ready_i         (cmp_acc_ready),
      .ct_cmp_strm_o           (ct_cmp_strm),
      .cmp_ct_ready_i          (cmp_ct_ready),
      .keccak_cmp_strm0_o      (keccak_cmp_strm[0]),
      .keccak_cmp_strm1_o      (keccak_cmp_strm[1]),
      .cmp_keccak_ready_i      (cmp_keccak_ready),
      .cmp_wr_strm0_i          (cmp_wr_strm[0]),
      .cmp_wr_strm1_i          (cmp_wr_strm[1]),
      .wr_cmp_ready_o          (wr_cmp_ready),
      .scratch_cmp_strm0_o     (scratch_cmp_strm[0]),
      .scratch_cmp_strm1_o     (scratch_cmp_strm[1]),
      .cmp_scratch_ready_i     (cmp_scratch_ready),
      .coef0_req_o             (coef_req[0]),
      .coef1_req_o             (coef_req[1]),
      .dense_req_o             (dense_req),
      .acc0_rd_o               (acc_rd[0]),
      .acc0_wr_o               (acc_wr[0]),
      .acc1_rd_o               (acc_rd[1]),
      .acc1_wr_o               (acc_wr[1]),
      .acc0_rdata_i            (acc_rdata[0]),
      .acc1_rdata_i            (acc_rdata[1]),
      .scratch0_req_o          (scratch0_req),
      .scratch1_req_o          (scratch1_req),
      .scratch0_rdata_i        (scratch_rdata[0]),
      .scratch1_rdata_i        (scratch_rdata[1]),
      .ct_req_o                (ct_req),
      .ct_rdata_i              (ct_rdata)
  );

  always_comb begin
    src_strm[0] = '0;
    src_strm[1] = '0;
    if (src_words[0].size() != 0 && !src_gap) begin
      for (int s = 0; s < 2; s++) begin
        src_strm[s].valid = 1'b1;
        src_strm[s].last  = src_words[s].size() == 1;
        src_strm[s].strb  = '1;
        src_strm[s].data  = src_words[s][0];
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && src_strm[0].valid && sink_ready[src_sink]) begin
      void'(src_words[0].pop_front());
      void'(src_words[1].pop_front());
    end
    src_gap <= ($urandom_range(99) < stall_percent);
  end

  always_comb begin
    cmp_wr_strm[0] = '0;
    cmp_wr_strm[1] = '0;
    if (cmp_wr_words.size() != 0 && !cmp_wr_gap) begin
      cmp_wr_strm[cmp_wr_share].valid = 1'b1;
      cmp_wr_strm[cmp_wr_share].last  = cmp_wr_words.size() == 1;
      cmp_wr_strm[cmp_wr_share].strb  = '1;
      cmp_wr_strm[cmp_wr_share].data  = cmp_wr_words[0];
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && cmp_wr_strm[cmp_wr_share].valid && wr_cmp_ready) void'(cmp_wr_words.pop_front());
    cmp_wr_gap <= ($urandom_range(99) < stall_percent);
  end

  // accumulator and ciphertext rams, one read cycle
  logic [WordW-1:0] acc_ram[2][AccDepth];
  logic [WordW-1:0] ct_ram[CtDepth];

  always @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      if (acc_rd[s].cs) acc_rdata[s] <= acc_ram[s][acc_rd[s].addr];
      if (acc_wr[s].cs) acc_ram[s][acc_wr[s].addr] <= acc_wr[s].wdata;
    end
    if (ct_req.cs && ct_req.we) ct_ram[ct_req.addr] <= ct_req.wdata;
    if (ct_req.cs && !ct_req.we) ct_rdata <= ct_ram[ct_req.addr];
  end

  // words taken by the compare unit and the encoder
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int s = 0; s < 2; s++) begin
        if (rs_strm[0].valid && rs_ready) rs_got[s].push_back(rs_strm[s].data);
        if (scratch_cmp_strm[0].valid && cmp_scratch_ready)
          scratch_cmp_got[s].push_back(scratch_cmp_strm[s].data);
        if (acc_cmp_strm[0].valid && cmp_acc_ready) acc_cmp_got[s].push_back(acc_cmp_strm[s].data);
        if (keccak_cmp_strm[0].valid && cmp_keccak_ready)
          keccak_cmp_got[s].push_back(keccak_cmp_strm[s].data);
      end
      if (keccak_cmp_strm[0].valid && !cfg.keccak_to_cmp) begin
        errors++;
        $error("squeeze word offered to the compare unit without its route");
      end
      if (acc_cmp_strm[0].valid && cmp_acc_ready && acc_cmp_strm[0].last)
        acc_cmp_last_strb <= acc_cmp_strm[0].strb;
      if (ct_cmp_strm.valid && cmp_ct_ready) ct_cmp_got.push_back(ct_cmp_strm.data);
    end
    rs_ready <= ($urandom_range(99) >= stall_percent);
    cmp_acc_ready <= ($urandom_range(99) >= stall_percent);
    cmp_scratch_ready <= ($urandom_range(99) >= stall_percent);
    cmp_ct_ready <= ($urandom_range(99) >= stall_percent);
    cmp_keccak_ready <= ($urandom_range(99) >= stall_percent);
  end

  // scratch rams, one read cycle
  logic [WordW-1:0] scratch_ram[2][ScratchDepth];

  always @(posedge clk_i) begin
    if (scratch0_req.cs && !scratch0_req.we) scratch_rdata[0] <= scratch_ram[0][scratch0_req.addr];
    if (scratch1_req.cs && !scratch1_req.we) scratch_rdata[1] <= scratch_ram[1][scratch1_req.addr];
  end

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
  byte unsigned written[2][$];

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
      if (en[UnitDma] && wr_strm0.valid && wr_ready0) begin
        for (int b = 0; b < StrbW; b++)
        if (wr_strm0.strb[b]) written[0].push_back(wr_strm0.data[8*b+:8]);
      end
      if (en[UnitDma] && wr_strm1.valid && wr_ready1) begin
        for (int b = 0; b < StrbW; b++)
        if (wr_strm1.strb[b]) written[1].push_back(wr_strm1.data[8*b+:8]);
      end
    end
    rd_gap <= ($urandom_range(99) < stall_percent);
    abs_ready <= ($urandom_range(99) >= stall_percent);
    wr_ready0 <= ($urandom_range(99) >= stall_percent);
    wr_ready1 <= ($urandom_range(99) >= stall_percent);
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
      written[s].delete();
      rs_got[s].delete();
      acc_cmp_got[s].delete();
      scratch_cmp_got[s].delete();
      keccak_cmp_got[s].delete();
    end
    ct_cmp_got.delete();
  endtask

  task automatic wait_done(input string name);
    int unsigned cycles;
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
  endtask

  // scratch words out to a dma write, one share or the two recombined
  task automatic run_scratch_out(input string name, input dpk_pass_e pass, input int unsigned base,
                                 input int unsigned bytes, input int unsigned stall);
    int unsigned share;
    logic [WordW-1:0] want;
    clear_records();
    stall_percent = stall;
    for (int s = 0; s < 2; s++)
      for (int a = 0; a < ScratchDepth; a++) scratch_ram[s][a] = {$urandom, $urandom};
    share = (pass == PassShare1) ? 1 : 0;

    cfg = '0;
    cfg.absorb_src = SrcNone;
    cfg.scratch_src = SrcNone;
    cfg.dma_wr_src = SrcScratch;
    cfg.scratch_rd_base = ScratchAddrW'(base);
    cfg.scratch_rd_words = 4'((bytes + 7) / 8);
    cfg.scratch_rd_pass = pass;
    cfg.acc_rd_pass = PassBoth;
    cfg.align_bytes = ByteLenW'(bytes);

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    wait_done(name);

    expect_eq({name, ": written bytes"}, written[share].size(), bytes);
    expect_eq({name, ": bytes on the other share"}, written[1-share].size(), 0);
    for (int i = 0; i < bytes && i < written[share].size(); i++) begin
      want = (pass == PassRecomb) ? scratch_ram[0][base+i/8] ^ scratch_ram[1][base+i/8]
           : scratch_ram[share][base+i/8];
      expect_eq({name, ": written byte"}, written[share][i], want[8*(i%8)+:8]);
    end
  endtask

  // a clear while a scratch write to the dma is held back; nothing is offered after it, and the
  // next step runs as usual
  task automatic run_clear(input string name);
    cfg = '0;
    cfg.dma_wr_src = SrcScratch;
    cfg.scratch_rd_base = 5'd3;
    cfg.scratch_rd_words = 4'd6;
    cfg.scratch_rd_pass = PassShare0;
    cfg.align_bytes = ByteLenW'(44);
    clear_records();
    stall_percent = 100;
    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    repeat (12) @(negedge clk_i);
    clear = 1'b1;
    @(negedge clk_i);
    clear = 1'b0;
    stall_percent = 0;
    for (int i = 0; i < 20; i++) begin
      @(negedge clk_i);
      expect_eq({name, ": write offered after the clear"}, wr_strm0.valid, 0);
      expect_eq({name, ": done after the clear"}, done, 0);
      expect_eq({name, ": scratch read after the clear"}, scratch0_req.cs, 0);
    end
    expect_eq({name, ": bytes written"}, written[0].size(), 0);
    cfg = '0;
  endtask

  // words of a unit stream written into the scratch from a base, both shares
  task automatic run_sink(input string name, input sink_e sink, input int unsigned base,
                          input int unsigned words, input int unsigned stall);
    logic [WordW-1:0] sent[2][$];
    clear_records();
    stall_percent = stall;
    src_sink = sink;
    for (int w = 0; w < words; w++) begin
      for (int s = 0; s < 2; s++) begin
        sent[s].push_back({$urandom, $urandom});
        src_words[s].push_back(sent[s][w]);
      end
    end
    cfg = '0;
    unique case (sink)
      SinkKeccak: cfg.scratch_src = SrcKeccak;
      SinkDraw: cfg.scratch_src = SrcDraw;
      default: cfg.scratch_src = SrcRs;
    endcase
    cfg.scratch_wr_base = ScratchAddrW'(base);

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    wait_done(name);

    expect_eq({name, ": words left"}, src_words[0].size(), 0);
    for (int s = 0; s < 2; s++) begin
      expect_eq({name, ": scratch writes"}, scratch_writes[s], words);
      for (int w = 0; w < words; w++) begin
        expect_eq({name, ": scratch word"}, scratch_mem[s].exists(base + w
                  ) ? scratch_mem[s][base+w] : 'x, sent[s][w]);
      end
    end
    cfg = '0;
  endtask

  // accumulator words out to a dma write, one share or the two recombined
  task automatic run_acc_out(input string name, input dpk_pass_e pass, input int unsigned bytes,
                             input int unsigned stall);
    int unsigned share;
    logic [WordW-1:0] want;
    clear_records();
    stall_percent = stall;
    for (int s = 0; s < 2; s++) for (int a = 0; a < 64; a++) acc_ram[s][a] = {$urandom, $urandom};
    share = (pass == PassShare1) ? 1 : 0;

    cfg = '0;
    cfg.dma_wr_src = SrcAcc;
    cfg.acc_rd_words = WordCountW'((bytes + 7) / 8);
    cfg.acc_rd_pass = pass;
    cfg.scratch_rd_pass = PassBoth;
    cfg.align_bytes = ByteLenW'(bytes);

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    wait_done(name);

    expect_eq({name, ": written bytes"}, written[share].size(), bytes);
    expect_eq({name, ": bytes on the other share"}, written[1-share].size(), 0);
    for (int i = 0; i < bytes && i < written[share].size(); i++) begin
      want = (pass == PassRecomb) ? acc_ram[0][i/8] ^ acc_ram[1][i/8] : acc_ram[share][i/8];
      expect_eq({name, ": written byte"}, written[share][i], want[8*(i%8)+:8]);
    end
    cfg = '0;
  endtask

  // a field of the dma read data into the ciphertext ram from address 0
  task automatic run_ct_in(input string name, input int unsigned offset, input int unsigned bytes,
                           input int unsigned stall);
    byte unsigned image[];
    logic [WordW-1:0] word;
    int unsigned first_word, words;
    clear_records();
    stall_percent = stall;
    first_word = offset / 8;
    words = (offset % 8 + bytes + 7) / 8;
    image = new[8 * (first_word + words)];
    foreach (image[i]) image[i] = 8'($urandom);
    rd_share = 0;
    for (int w = 0; w < words; w++) begin
      for (int b = 0; b < 8; b++) word[8*b+:8] = image[8*(first_word+w)+b];
      rd_words.push_back(word);
    end
    for (int a = 0; a < 64; a++) ct_ram[a] = {$urandom, $urandom};
    cfg = '0;
    cfg.ct_from_dma = 1'b1;
    cfg.align_in_offset = 3'(offset % 8);
    cfg.align_bytes = ByteLenW'(bytes);

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    wait_done(name);

    expect_eq({name, ": read words left"}, rd_words.size(), 0);
    for (int i = 0; i < bytes; i++) begin
      word = ct_ram[i/8];
      expect_eq({name, ": ciphertext byte"}, word[8*(i%8)+:8], image[offset+i]);
    end
    cfg = '0;
  endtask

  // ciphertext words into the dense rams, or added into accumulator share 0
  task automatic run_ct_out(input string name, input int unsigned base, input int unsigned words,
                            input logic to_xor, input int unsigned stall);
    logic [WordW-1:0] acc_before[2][$];
    clear_records();
    stall_percent = stall;
    for (int a = 0; a < 128; a++) ct_ram[a] = {$urandom, $urandom};
    for (int s = 0; s < 2; s++) begin
      for (int a = 0; a < words + 2; a++) begin
        acc_ram[s][a] = {$urandom, $urandom};
        acc_before[s].push_back(acc_ram[s][a]);
      end
    end
    cfg = '0;
    cfg.ct_rd_base = CtAddrW'(base);
    cfg.ct_rd_words = (CtAddrW + 1)'(words);
    cfg.dense_from_ct = !to_xor;
    cfg.acc_xor = to_xor;
    cfg.lanes = 4'b0011;
    cfg.align_bytes = ByteLenW'(8 * words);

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    wait_done(name);

    for (int w = 0; w < words; w++) begin
      if (to_xor) begin
        expect_eq({name, ": acc share 0 word"}, acc_ram[0][w], acc_before[0][w] ^ ct_ram[base+w]);
        expect_eq({name, ": acc share 1 word"}, acc_ram[1][w], acc_before[1][w]);
      end else begin
        for (int lane = 0; lane < 2; lane++) begin
          expect_eq({name, ": dense word"}, dense_mem[lane].exists(w) ? dense_mem[lane][w] : 'x,
                    ct_ram[base+w]);
        end
      end
    end
    expect_eq({name, ": acc word past the field"}, acc_ram[0][words], acc_before[0][words]);
    expect_eq({name, ": dense writes"}, dense_writes[0], to_xor ? 0 : words);
    cfg = '0;
  endtask

  // a compare step: received words from the ciphertext ram and computed words from the
  // accumulators, each taken by the compare unit at its own pace
  task automatic run_compare(input string name, input int unsigned words, input int unsigned bytes,
                             input int unsigned stall);
    logic [StrbW-1:0] want_strb;
    logic [WordW-1:0] want;
    clear_records();
    stall_percent = stall;
    for (int a = 0; a < 64; a++) ct_ram[a] = {$urandom, $urandom};
    for (int s = 0; s < 2; s++) begin
      for (int a = 0; a < 64; a++) acc_ram[s][a] = {$urandom, $urandom};
      for (int a = 0; a < ScratchDepth; a++) scratch_ram[s][a] = {$urandom, $urandom};
    end
    cfg = '0;
    cfg.ct_rd_words = (CtAddrW + 1)'(words);
    cfg.ct_to_cmp = 1'b1;
    cfg.acc_to_cmp = 1'b1;
    cfg.acc_rd_words = WordCountW'(words);
    cfg.acc_rd_pass = PassBoth;
    cfg.scratch_rd_pass = PassBoth;
    cfg.align_bytes = ByteLenW'(bytes);

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    wait_done(name);

    expect_eq({name, ": received words"}, ct_cmp_got.size(), words);
    for (int w = 0; w < words && w < ct_cmp_got.size(); w++) begin
      want = ct_ram[w];
      if (w == words - 1 && bytes % 8 != 0) want &= ~({WordW{1'b1}} << (8 * (bytes % 8)));
      expect_eq({name, ": received word"}, ct_cmp_got[w], want);
    end
    for (int s = 0; s < 2; s++) begin
      expect_eq({name, ": computed words"}, acc_cmp_got[s].size(), words);
      for (int w = 0; w < words && w < acc_cmp_got[s].size(); w++)
      expect_eq({name, ": computed word"}, acc_cmp_got[s][w], acc_ram[s][w]);
      expect_eq({name, ": key words from the scratch"}, scratch_cmp_got[s].size(), 0);
    end
    want_strb = (bytes % 8 == 0) ? '1 : ~({StrbW{1'b1}} << (bytes % 8));
    expect_eq({name, ": last computed strobes"}, acc_cmp_last_strb, want_strb);
    cfg = '0;
  endtask

  // K of encapsulation from the scratch into the compare unit's output register
  task automatic run_key_load(input string name, input int unsigned base, input int unsigned stall);
    clear_records();
    stall_percent = stall;
    for (int s = 0; s < 2; s++)
      for (int a = 0; a < ScratchDepth; a++) scratch_ram[s][a] = {$urandom, $urandom};
    cfg = '0;
    cfg.scratch_to_cmp = 1'b1;
    cfg.scratch_rd_base = ScratchAddrW'(base);
    cfg.scratch_rd_words = 4'(CmpKeyWords);
    cfg.scratch_rd_pass = PassBoth;

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    wait_done(name);

    for (int s = 0; s < 2; s++) begin
      expect_eq({name, ": key words"}, scratch_cmp_got[s].size(), CmpKeyWords);
      for (int w = 0; w < CmpKeyWords && w < scratch_cmp_got[s].size(); w++)
      expect_eq({name, ": key word"}, scratch_cmp_got[s][w], scratch_ram[s][base+w]);
    end
    cfg = '0;
  endtask

  // A key squeeze: its first four words to the compare unit, and with a scratch sink the rest into
  // the scratch from a base. Without a scratch sink the squeeze has the four words only.
  task automatic run_key_squeeze(input string name, input int unsigned words, input logic scratch,
                                 input int unsigned base, input int unsigned stall);
    logic [WordW-1:0] sent[2][$];
    clear_records();
    stall_percent = stall;
    src_sink = SinkKeccak;
    for (int w = 0; w < words; w++) begin
      for (int s = 0; s < 2; s++) begin
        sent[s].push_back({$urandom, $urandom});
        src_words[s].push_back(sent[s][w]);
      end
    end
    cfg = '0;
    cfg.keccak_to_cmp = 1'b1;
    cfg.scratch_src = scratch ? SrcKeccak : SrcNone;
    cfg.scratch_wr_base = ScratchAddrW'(base);

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    wait_done(name);

    // without a scratch sink the route is done at once, and the compare unit takes the words
    for (int i = 0; i < Timeout && src_words[0].size() != 0; i++) @(negedge clk_i);
    @(negedge clk_i);

    expect_eq({name, ": words left"}, src_words[0].size(), 0);
    for (int s = 0; s < 2; s++) begin
      expect_eq({name, ": words to the compare unit"}, keccak_cmp_got[s].size(), CmpKeyWords);
      for (int w = 0; w < CmpKeyWords && w < keccak_cmp_got[s].size(); w++)
      expect_eq({name, ": key word"}, keccak_cmp_got[s][w], sent[s][w]);
      expect_eq({name, ": scratch writes"}, scratch_writes[s], words - CmpKeyWords);
      for (int w = CmpKeyWords; w < words; w++) begin
        expect_eq({name, ": scratch word"}, scratch_mem[s].exists(base + w - CmpKeyWords
                  ) ? scratch_mem[s][base+w-CmpKeyWords] : 'x, sent[s][w]);
      end
    end
    cfg = '0;
    src_words[0].delete();
    src_words[1].delete();
  endtask

  // one share of the selected key from the compare unit to its buffer through the aligner
  task automatic run_key_write(input string name, input int unsigned share,
                               input int unsigned stall);
    logic [WordW-1:0] sent[$];
    clear_records();
    stall_percent = stall;
    cmp_wr_share  = share;
    for (int w = 0; w < CmpKeyWords; w++) begin
      sent.push_back({$urandom, $urandom});
      cmp_wr_words.push_back(sent[w]);
    end
    cfg = '0;
    cfg.dma_wr_src = SrcCmp;
    cfg.dma_share = 1'(share);
    cfg.scratch_rd_pass = PassBoth;
    cfg.acc_rd_pass = PassBoth;
    cfg.align_bytes = ByteLenW'(8 * CmpKeyWords);

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    wait_done(name);

    expect_eq({name, ": key words left"}, cmp_wr_words.size(), 0);
    expect_eq({name, ": written bytes"}, written[share].size(), 8 * CmpKeyWords);
    expect_eq({name, ": bytes on the other share"}, written[1-share].size(), 0);
    for (int i = 0; i < 8 * CmpKeyWords && i < written[share].size(); i++)
      expect_eq({name, ": written byte"}, written[share][i], sent[i/8][8*(i%8)+:8]);
    cfg = '0;
  endtask

  // message words from the scratch into the reed-solomon encoder
  task automatic run_rs_feed(input string name, input int unsigned words, input int unsigned stall);
    clear_records();
    stall_percent = stall;
    for (int s = 0; s < 2; s++)
      for (int a = 0; a < ScratchDepth; a++) scratch_ram[s][a] = {$urandom, $urandom};
    cfg = '0;
    cfg.scratch_to_rs = 1'b1;
    cfg.scratch_rd_base = 5'd7;
    cfg.scratch_rd_words = 4'(words);
    cfg.scratch_rd_pass = PassBoth;

    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
    wait_done(name);

    for (int s = 0; s < 2; s++) begin
      expect_eq({name, ": message words"}, rs_got[s].size(), words);
      for (int w = 0; w < words && w < rs_got[s].size(); w++)
      expect_eq({name, ": message word"}, rs_got[s][w], scratch_ram[s][7+w]);
    end
    cfg = '0;
  endtask

  function automatic logic [255:0] random_bits();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // the dma belongs to the host while the sequencer does not enable it
  task automatic check_host_side();
    logic [255:0] bits;
    stall_percent = 0;
    @(negedge clk_i);
    en[UnitDma]   = 1'b0;
    en[UnitRoute] = 1'b0;
    for (int i = 0; i < 8; i++) begin
      bits = random_bits();
      host_cmd_valid = bits[0];
      dma_cmd_ready = bits[1];
      dma_done = bits[2];
      host_ready = 1'b0;
      host_cmd = dpk_dma_cmd_t'(bits[100+:$bits(dpk_dma_cmd_t)]);
      host_strm = dpk_strm_t'(bits[20+:$bits(dpk_strm_t)]);
      rd_share = 0;
      rd_words.push_back(bits[180+:WordW]);

      // a step's dma source left in the configuration does not take the host's read data
      cfg = '0;
      cfg.dense_from_dma = bits[4];
      #1;
      expect_eq("host command valid", dma_cmd_valid, host_cmd_valid);
      expect_wide("host command", dma_cmd, host_cmd);
      expect_eq("host command ready", host_cmd_ready, dma_cmd_ready);
      expect_eq("host done", host_done, dma_done);
      expect_wide("host write data", wr_strm0, host_strm);
      expect_eq("host write ready", host_wr_ready, wr_ready0);
      expect_wide("host read data", host_rd_strm, rd_strm[0]);
      expect_eq("host read data valid", host_rd_strm.valid, 1);
      expect_eq("read ready from the host", rd_ready[0], host_ready);
      rd_words.delete();
      @(negedge clk_i);
    end
    cfg = '0;
    host_cmd_valid = 1'b0;
    dma_cmd_ready = 1'b0;
    dma_done = 1'b0;
    host_strm = '0;
    en[UnitDma] = 1'b1;
    en[UnitRoute] = 1'b1;
    @(negedge clk_i);
  endtask

  // ram requests under flush, zero and the unit that owns each ram
  task automatic check_ram_ports();
    logic [255:0] bits;
    int unsigned addrs[5] = '{3, 31, 400, 900, 1500};
    bits = random_bits();
    samp_coef_req[0] = dpk_coef_req_t'(bits[0+:$bits(dpk_coef_req_t)]);
    samp_coef_req[1] = dpk_coef_req_t'(bits[40+:$bits(dpk_coef_req_t)]);
    samp_dense_req = dpk_dense_req_t'(bits[80+:$bits(dpk_dense_req_t)]);
    bits = random_bits();
    mul_coef_req[0] = dpk_coef_req_t'(bits[0+:$bits(dpk_coef_req_t)]);
    mul_coef_req[1] = dpk_coef_req_t'(bits[40+:$bits(dpk_coef_req_t)]);
    mul_acc_rd[0] = dpk_acc_rd_req_t'(bits[80+:$bits(dpk_acc_rd_req_t)]);
    mul_acc_rd[1] = dpk_acc_rd_req_t'(bits[100+:$bits(dpk_acc_rd_req_t)]);
    mul_acc_wr[0] = dpk_acc_wr_req_t'(bits[120+:$bits(dpk_acc_wr_req_t)]);
    bits = random_bits();
    mul_acc_wr[1] = dpk_acc_wr_req_t'(bits[0+:$bits(dpk_acc_wr_req_t)]);
    rm_acc_rd[0] = dpk_acc_rd_req_t'(bits[80+:$bits(dpk_acc_rd_req_t)]);
    rm_acc_rd[1] = dpk_acc_rd_req_t'(bits[100+:$bits(dpk_acc_rd_req_t)]);
    rm_acc_wr[0] = dpk_acc_wr_req_t'(bits[120+:$bits(dpk_acc_wr_req_t)]);
    bits = random_bits();
    rm_acc_wr[1] = dpk_acc_wr_req_t'(bits[0+:$bits(dpk_acc_wr_req_t)]);
    for (int lane = 0; lane < MaxLanes; lane++) begin
      bits = random_bits();
      mul_dense_req[lane] = dpk_dense_req_t'(bits[0+:$bits(dpk_dense_req_t)]);
    end
    cfg = '0;
    cfg.lanes = 4'b0101;

    // flush reads address 0 of every ram of the job, and with zero_all the public ones too
    for (int all = 0; all < 2; all++) begin
      @(negedge clk_i);
      flush = 1'b1;
      zero_all = 1'(all);
      #1;
      expect_wide("flush scratch 0", scratch0_req, {1'b1, 1'b0, ScratchAddrW'(0), WordW'(0)});
      expect_wide("flush scratch 1", scratch1_req, {1'b1, 1'b0, ScratchAddrW'(0), WordW'(0)});
      expect_wide("flush coef 0", coef_req[0], {1'b1, 1'b0, CoefAddrW'(0), CoefW'(0)});
      expect_wide("flush coef 1", coef_req[1], {1'b1, 1'b0, CoefAddrW'(0), CoefW'(0)});
      expect_wide("flush acc 0", acc_rd[0], {1'b1, AccAddrW'(0)});
      expect_wide("flush acc 1", acc_rd[1], {1'b1, AccAddrW'(0)});
      expect_eq("flush acc write", acc_wr[0].cs, 0);
      for (int lane = 0; lane < MaxLanes; lane++)
      expect_wide("flush dense", dense_req[lane],
                  all ? {1'b1, 1'b0, DenseAddrW'(0), WordW'(0)} : '0);
      expect_wide("flush ct", ct_req, all ? {1'b1, 1'b0, CtAddrW'(0), WordW'(0)} : '0);
    end
    flush = 1'b0;

    // zero writes each ram whose depth covers the address
    for (int all = 0; all < 2; all++) begin
      foreach (addrs[i]) begin
        @(negedge clk_i);
        zero = 1'b1;
        zero_all = 1'(all);
        zero_addr = CtAddrW'(addrs[i]);
        #1;
        if (addrs[i] < ScratchDepth)
          expect_wide("zero scratch", scratch0_req, {1'b1, 1'b1, ScratchAddrW'(addrs[i]), WordW'(0)
                      });
        else expect_eq("no zero of the scratch", scratch0_req.cs, 0);
        expect_wide("zero scratch 1", scratch1_req, scratch0_req);
        expect_wide("zero coef", coef_req[0],
                    (addrs[i] < CoefDepth) ? {1'b1, 1'b1, CoefAddrW'(addrs[i]), CoefW'(0)} : '0);
        expect_wide("zero coef 1", coef_req[1], coef_req[0]);
        expect_wide("zero acc", acc_wr[0],
                    (addrs[i] < AccDepth) ? {1'b1, AccAddrW'(addrs[i]), WordW'(0)} : '0);
        expect_wide("zero acc 1", acc_wr[1], acc_wr[0]);
        for (int lane = 0; lane < MaxLanes; lane++)
        expect_wide(
            "zero dense", dense_req[lane],
            (all && addrs[i] < DenseDepth) ? {1'b1, 1'b1, DenseAddrW'(addrs[i]), WordW'(0)} : '0);
        expect_wide("zero ct", ct_req, all ? {1'b1, 1'b1, CtAddrW'(addrs[i]), WordW'(0)} : '0);
      end
    end
    zero = 1'b0;
    zero_all = 1'b0;
    zero_addr = '0;

    // the sampler owns the coefficient and dense rams while enabled
    @(negedge clk_i);
    en[UnitSamp] = 1'b1;
    en[UnitMul] = 1'b1;
    cfg.coef_to_mul = 1'b1;
    cfg.dense_from_samp = 1'b1;
    #1;
    expect_wide("sampler coef 0", coef_req[0], samp_coef_req[0]);
    expect_wide("sampler coef 1", coef_req[1], samp_coef_req[1]);
    for (int lane = 0; lane < MaxLanes; lane++)
      expect_wide("sampler dense", dense_req[lane], cfg.lanes[lane] ? samp_dense_req : '0);

    // then the multiplier, for the rams its step takes
    @(negedge clk_i);
    en[UnitSamp] = 1'b0;
    cfg.dense_from_samp = 1'b0;
    cfg.dense_to_mul = 1'b1;
    cfg.acc_to_mul = 1'b1;
    en[UnitRm] = 1'b1;
    #1;
    expect_wide("multiplier coef 0", coef_req[0], mul_coef_req[0]);
    expect_wide("multiplier coef 1", coef_req[1], mul_coef_req[1]);
    for (int lane = 0; lane < MaxLanes; lane++)
      expect_wide("multiplier dense", dense_req[lane], mul_dense_req[lane]);
    for (int s = 0; s < 2; s++) begin
      expect_wide("multiplier acc read", acc_rd[s], mul_acc_rd[s]);
      expect_wide("multiplier acc write", acc_wr[s], mul_acc_wr[s]);
    end

    // and the reed-muller decoder for the accumulators otherwise
    @(negedge clk_i);
    cfg.acc_to_mul = 1'b0;
    #1;
    for (int s = 0; s < 2; s++) begin
      expect_wide("decoder acc read", acc_rd[s], rm_acc_rd[s]);
      expect_wide("decoder acc write", acc_wr[s], rm_acc_wr[s]);
    end

    // no owner: every request idle
    @(negedge clk_i);
    en[UnitMul] = 1'b0;
    en[UnitRm] = 1'b0;
    cfg = '0;
    #1;
    expect_wide("idle coef", coef_req[0], '0);
    for (int lane = 0; lane < MaxLanes; lane++) expect_wide("idle dense", dense_req[lane], '0);
    expect_eq("idle acc read", acc_rd[0].cs, 0);
    expect_wide("idle acc write", acc_wr[1], '0);
    @(negedge clk_i);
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
    cfg.dma_share = 1'(share);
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
    flush = 1'b0;
    zero = 1'b0;
    zero_all = 1'b0;
    zero_addr = '0;
    host_cmd_valid = 1'b0;
    host_cmd = '0;
    host_strm = '0;
    host_ready = 1'b0;
    dma_cmd_ready = 1'b0;
    dma_done = 1'b0;
    samp_coef_req = '{default: '0};
    samp_dense_req = '0;
    mul_coef_req = '{default: '0};
    mul_dense_req = '{default: '0};
    mul_acc_rd = '{default: '0};
    mul_acc_wr = '{default: '0};
    rm_acc_rd = '{default: '0};
    rm_acc_wr = '{default: '0};
    src_sink = SinkKeccak;
    cmp_wr_share = 0;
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

    // scratch words out to the dma
    run_scratch_out("scratch share 0 out", PassShare0, 0, 32, 0);
    run_scratch_out("scratch share 1 out, stalls", PassShare1, 9, 45, 40);
    run_scratch_out("scratch recombined out", PassRecomb, 20, 96, 30);
    run_clear("clear in a held write");
    run_scratch_out("scratch out after a clear", PassShare0, 3, 44, 20);

    // unit streams into the scratch
    run_sink("squeeze into the scratch", SinkKeccak, 4, 5, 0);
    run_sink("draw into the scratch, stalls", SinkDraw, 0, 8, 40);
    run_sink("reed-solomon into the scratch", SinkRs, 17, 3, 20);

    // key squeezes into the compare unit, alone and split with the scratch
    run_key_squeeze("K_bar squeeze into the compare unit", CmpKeyWords, 1'b0, 0, 0);
    run_key_squeeze("K_bar squeeze, stalls", CmpKeyWords, 1'b0, 0, 40);
    run_key_squeeze("G squeeze split", 2 * CmpKeyWords, 1'b1, 12, 0);
    run_key_squeeze("G squeeze split, stalls", 2 * CmpKeyWords, 1'b1, 12, 50);
    run_sink("squeeze into the scratch after a split", SinkKeccak, 4, 5, 20);

    // key shares from the compare unit to the dma
    run_key_write("key share 0 write", 0, 0);
    run_key_write("key share 1 write, stalls", 1, 40);
    run_key_write("key share 0 write, stalls", 0, 60);

    // accumulator words out to the dma
    run_acc_out("acc share 0 out", PassShare0, 64, 0);
    run_acc_out("acc share 1 out, stalls", PassShare1, 203, 40);
    run_acc_out("acc recombined out", PassRecomb, 120, 20);

    // ciphertext in from the dma, then out to the dense rams and into the accumulator
    run_ct_in("ciphertext from the dma", 5, 77, 30);
    run_ct_out("ciphertext into the dense rams", 4, 9, 1'b0, 20);
    run_ct_out("ciphertext added into the accumulator", 0, 6, 1'b1, 30);

    // the compare unit's streams, the key of encapsulation, and the encoder's message
    run_compare("compare feeds", 7, 53, 30);
    run_compare("compare feeds, whole last word", 3, 24, 0);
    run_key_load("key load from the scratch", 2, 0);
    run_key_load("key load from the scratch, stalls", 26, 40);
    run_rs_feed("encoder message", 5, 30);

    check_host_side();
    check_ram_ports();

    if (errors == 0 && checks > 0) $display("PASS tb_dpk_route: %0d checks", checks);
    else $fatal(1, "%0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
