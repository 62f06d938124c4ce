module dpk_route
  import dpk_pkg::*;
  import dpk_seq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  dpk_unit_vec_t                seq_all_en_i,
    input  logic                         seq_route_start_i,
    input  logic                         seq_route_clear_i,
    output logic                         route_seq_done_o,
    input  dpk_route_cfg_t               seq_route_cfg_i,
    input  logic                         seq_route_zero_i,
    input  logic                         seq_route_zero_all_i,
    input  logic                         seq_route_flush_i,
    input  logic           [CtAddrW-1:0] seq_route_zero_addr_i,

    // dma command owner
    input  logic               host_dma_cmd_valid_i,
    input  dpk_dma_cmd_t       host_dma_cmd_i,
    output logic               dma_host_cmd_ready_o,
    output logic               dma_host_done_o,
    output logic         [1:0] dma_host_err_o,
    input  logic               seq_dma_cmd_valid_i,
    input  dpk_dma_cmd_t       seq_dma_cmd_i,
    output logic               dma_seq_cmd_ready_o,
    output logic               dma_seq_done_o,
    output logic         [1:0] dma_seq_err_o,
    output logic               route_dma_cmd_valid_o,
    output dpk_dma_cmd_t       route_dma_cmd_o,
    input  logic               dma_route_cmd_ready_i,
    input  logic               dma_route_done_i,
    input  logic         [1:0] dma_route_err_i,

    // dma data
    input  dpk_strm_t dma_rd_strm0_i,
    input  dpk_strm_t dma_rd_strm1_i,
    output logic      route_dma_rd_ready0_o,
    output logic      route_dma_rd_ready1_o,
    output dpk_strm_t route_dma_wr_strm0_o,
    output dpk_strm_t route_dma_wr_strm1_o,
    input  logic      dma_wr_ready0_i,
    input  logic      dma_wr_ready1_i,
    output dpk_strm_t dma_host_strm_o,
    input  logic      host_dma_ready_i,
    input  dpk_strm_t host_dma_strm_i,
    output logic      dma_host_ready_o,

    // entropy draw
    input  dpk_strm_t prng_draw_strm0_i,
    input  dpk_strm_t prng_draw_strm1_i,
    output logic      draw_prng_ready_o,

    // keccak
    output dpk_strm_t route_keccak_abs_strm0_o,
    output dpk_strm_t route_keccak_abs_strm1_o,
    input  logic      keccak_abs_ready_i,
    input  dpk_strm_t keccak_sqz_strm0_i,
    input  dpk_strm_t keccak_sqz_strm1_i,
    output logic      sqz_ready_o,

    // samplers
    output dpk_strm_t      keccak_samp_strm0_o,
    output dpk_strm_t      keccak_samp_strm1_o,
    input  logic           samp_keccak_ready_i,
    input  dpk_coef_req_t  samp_coef0_req_i,
    input  dpk_coef_req_t  samp_coef1_req_i,
    input  dpk_dense_req_t samp_dense_req_i,

    // multiplier
    input dpk_coef_req_t   mul_coef0_req_i,
    input dpk_coef_req_t   mul_coef1_req_i,
    input dpk_dense_req_t  mul_dense_req_i[MaxLanes],
    input dpk_acc_rd_req_t mul_acc0_rd_i,
    input dpk_acc_wr_req_t mul_acc0_wr_i,
    input dpk_acc_rd_req_t mul_acc1_rd_i,
    input dpk_acc_wr_req_t mul_acc1_wr_i,

    // decoders and encoders
    input  dpk_acc_rd_req_t rm_acc0_rd_i,
    input  dpk_acc_wr_req_t rm_acc0_wr_i,
    input  dpk_acc_rd_req_t rm_acc1_rd_i,
    input  dpk_acc_wr_req_t rm_acc1_wr_i,
    output dpk_strm_t       scratch_rs_strm0_o,
    output dpk_strm_t       scratch_rs_strm1_o,
    input  logic            rs_scratch_ready_i,
    input  dpk_strm_t       rs_scratch_strm0_i,
    input  dpk_strm_t       rs_scratch_strm1_i,
    output logic            scratch_rs_ready_o,

    // compare unit
    output dpk_strm_t acc_cmp_strm0_o,
    output dpk_strm_t acc_cmp_strm1_o,
    input  logic      cmp_acc_ready_i,
    output dpk_strm_t ct_cmp_strm_o,
    input  logic      cmp_ct_ready_i,
    output dpk_strm_t keccak_cmp_strm0_o,
    output dpk_strm_t keccak_cmp_strm1_o,
    input  logic      cmp_keccak_ready_i,
    input  dpk_strm_t cmp_wr_strm0_i,
    input  dpk_strm_t cmp_wr_strm1_i,
    output logic      wr_cmp_ready_o,
    output dpk_strm_t scratch_cmp_strm0_o,
    output dpk_strm_t scratch_cmp_strm1_o,
    input  logic      cmp_scratch_ready_i,

    // rams
    output dpk_coef_req_t                coef0_req_o,
    output dpk_coef_req_t                coef1_req_o,
    output dpk_dense_req_t               dense_req_o     [MaxLanes],
    output dpk_acc_rd_req_t              acc0_rd_o,
    output dpk_acc_wr_req_t              acc0_wr_o,
    output dpk_acc_rd_req_t              acc1_rd_o,
    output dpk_acc_wr_req_t              acc1_wr_o,
    input  logic             [WordW-1:0] acc0_rdata_i,
    input  logic             [WordW-1:0] acc1_rdata_i,
    output dpk_scratch_req_t             scratch0_req_o,
    output dpk_scratch_req_t             scratch1_req_o,
    input  logic             [WordW-1:0] scratch0_rdata_i,
    input  logic             [WordW-1:0] scratch1_rdata_i,
    output dpk_ct_req_t                  ct_req_o,
    input  logic             [WordW-1:0] ct_rdata_i
);

  logic en;
  assign en = seq_all_en_i[UnitRoute];

  logic seq_owns_dma;
  assign seq_owns_dma = seq_all_en_i[UnitDma];

  // dma command and completion
  assign route_dma_cmd_valid_o = seq_owns_dma ? seq_dma_cmd_valid_i : host_dma_cmd_valid_i;
  assign route_dma_cmd_o = seq_owns_dma ? seq_dma_cmd_i : host_dma_cmd_i;
  assign dma_seq_cmd_ready_o = seq_owns_dma && dma_route_cmd_ready_i;
  assign dma_host_cmd_ready_o = !seq_owns_dma && dma_route_cmd_ready_i;
  assign dma_seq_done_o = seq_owns_dma && dma_route_done_i;
  assign dma_host_done_o = !seq_owns_dma && dma_route_done_i;
  assign dma_seq_err_o = dma_route_err_i;
  assign dma_host_err_o = dma_route_err_i;

  // stream agents
  logic scratch_rd_done, acc_rd_done, scratch_wr_done;
  dpk_strm_t scratch_rd_strm0, scratch_rd_strm1;
  dpk_strm_t acc_rd_strm0, acc_rd_strm1;
  logic scratch_rd_ready, acc_rd_ready;
  logic scratch_rd_cs0, scratch_rd_cs1;
  logic [ScratchAddrW-1:0] scratch_rd_addr;
  logic acc_rd_cs0, acc_rd_cs1;
  logic [AccAddrW-1:0] acc_rd_addr;

  logic scratch_wr_valid;
  logic [ScratchAddrW-1:0] scratch_wr_addr_q;
  logic scratch_wr_busy_q;
  dpk_strm_t scratch_wr_strm0, scratch_wr_strm1;

  logic acc_reader_used, ct_reader_used;
  assign acc_reader_used = (seq_route_cfg_i.dma_wr_src == SrcAcc) || seq_route_cfg_i.acc_to_cmp;
  assign ct_reader_used  = seq_route_cfg_i.ct_rd_words != '0;

  logic ct_wr_valid;
  logic ct_rd_done, ct_rd_cs;
  logic [CtAddrW-1:0] ct_rd_addr;
  dpk_strm_t ct_rd_strm0, ct_rd_strm1;
  logic ct_rd_ready;

  dpk_route_reader #(
      .AddrW (ScratchAddrW),
      .CountW(4)
  ) u_scratch_reader (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (en),
      .clear_i    (seq_route_clear_i),
      .start_i    (seq_route_start_i),
      .base_i     (seq_route_cfg_i.scratch_rd_base),
      .words_i    (seq_route_cfg_i.scratch_rd_words),
      .pass_i     (seq_route_cfg_i.scratch_rd_pass),
      .grant_i    (!scratch_wr_valid && !seq_route_zero_i),
      .done_o     (scratch_rd_done),
      .rd_cs0_o   (scratch_rd_cs0),
      .rd_cs1_o   (scratch_rd_cs1),
      .rd_addr_o  (scratch_rd_addr),
      .rd_data0_i (scratch0_rdata_i),
      .rd_data1_i (scratch1_rdata_i),
      .out_strm0_o(scratch_rd_strm0),
      .out_strm1_o(scratch_rd_strm1),
      .out_ready_i(scratch_rd_ready)
  );

  dpk_route_reader #(
      .AddrW (AccAddrW),
      .CountW(WordCountW)
  ) u_acc_reader (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (en),
      .clear_i    (seq_route_clear_i),
      .start_i    (seq_route_start_i && acc_reader_used),
      .base_i     ('0),
      .words_i    (seq_route_cfg_i.acc_rd_words),
      .pass_i     (seq_route_cfg_i.acc_rd_pass),
      .grant_i    (!seq_route_zero_i),
      .done_o     (acc_rd_done),
      .rd_cs0_o   (acc_rd_cs0),
      .rd_cs1_o   (acc_rd_cs1),
      .rd_addr_o  (acc_rd_addr),
      .rd_data0_i (acc0_rdata_i),
      .rd_data1_i (acc1_rdata_i),
      .out_strm0_o(acc_rd_strm0),
      .out_strm1_o(acc_rd_strm1),
      .out_ready_i(acc_rd_ready)
  );

  // ciphertext ram reader, public words on share 0
  logic ct_rd_cs1;
  logic unused_ct_rd;
  assign unused_ct_rd = ^{ct_rd_strm1, ct_rd_cs1};

  dpk_route_reader #(
      .AddrW (CtAddrW),
      .CountW(CtAddrW + 1)
  ) u_ct_reader (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (en),
      .clear_i    (seq_route_clear_i),
      .start_i    (seq_route_start_i && ct_reader_used),
      .base_i     (seq_route_cfg_i.ct_rd_base),
      .words_i    (seq_route_cfg_i.ct_rd_words),
      .pass_i     (PassShare0),
      .grant_i    (!ct_wr_valid && !seq_route_zero_i),
      .done_o     (ct_rd_done),
      .rd_cs0_o   (ct_rd_cs),
      .rd_cs1_o   (ct_rd_cs1),
      .rd_addr_o  (ct_rd_addr),
      .rd_data0_i (ct_rdata_i),
      .rd_data1_i ('0),
      .out_strm0_o(ct_rd_strm0),
      .out_strm1_o(ct_rd_strm1),
      .out_ready_i(ct_rd_ready)
  );

  // byte aligner between a reader or the dma read data and its sinks; all sinks of a step take
  // the same source
  dpk_src_e align_src;
  logic align_used, align_done, align_in_ready, align_out_ready;
  dpk_strm_t align_in_strm0, align_in_strm1, align_out_strm0, align_out_strm1;
  logic to_absorb, to_write, to_dense, to_scratch, to_ct, to_acc_xor, to_cmp;
  logic rs_from_scratch, cmp_from_scratch;

  assign to_absorb  = seq_route_cfg_i.absorb_src != SrcNone;
  assign to_write   = seq_owns_dma && (seq_route_cfg_i.dma_wr_src != SrcNone);
  assign to_dense   = seq_route_cfg_i.dense_from_dma || seq_route_cfg_i.dense_from_ct;
  assign to_scratch = seq_route_cfg_i.scratch_src == SrcDma;
  assign to_ct      = seq_route_cfg_i.ct_from_dma;
  assign to_acc_xor = seq_route_cfg_i.acc_xor;
  assign to_cmp     = seq_route_cfg_i.ct_to_cmp;

  always_comb begin
    if (to_absorb) align_src = seq_route_cfg_i.absorb_src;
    else if (seq_route_cfg_i.dma_wr_src != SrcNone) align_src = seq_route_cfg_i.dma_wr_src;
    else if (ct_reader_used) align_src = SrcCt;
    else if (to_dense || to_scratch || to_ct) align_src = SrcDma;
    else align_src = SrcNone;
  end

  assign align_used = (align_src == SrcScratch) || (align_src == SrcAcc) || (align_src == SrcDma)
      || (align_src == SrcCt) || (align_src == SrcCmp);

  // a share-1 read or key write drives the aligner's control from its own valid, with no data on
  // share 0
  always_comb begin
    align_in_strm0 = '0;
    align_in_strm1 = '0;
    scratch_rd_ready = 1'b0;
    acc_rd_ready = 1'b0;
    route_dma_rd_ready0_o = 1'b0;
    route_dma_rd_ready1_o = 1'b0;
    ct_rd_ready = 1'b0;
    wr_cmp_ready_o = 1'b0;
    unique case (align_src)
      SrcScratch: begin
        align_in_strm0   = scratch_rd_strm0;
        align_in_strm1   = scratch_rd_strm1;
        scratch_rd_ready = align_in_ready;
      end
      SrcAcc: begin
        align_in_strm0 = acc_rd_strm0;
        align_in_strm1 = acc_rd_strm1;
        acc_rd_ready   = align_in_ready;
      end
      SrcCt: begin
        align_in_strm0 = ct_rd_strm0;
        ct_rd_ready = align_in_ready;
      end
      SrcCmp: begin
        if (seq_route_cfg_i.dma_share) begin
          align_in_strm0.valid = cmp_wr_strm1_i.valid;
          align_in_strm1 = cmp_wr_strm1_i;
        end else begin
          align_in_strm0 = cmp_wr_strm0_i;
        end
        wr_cmp_ready_o = align_in_ready;
      end
      SrcDma: begin
        if (seq_owns_dma && seq_route_cfg_i.dma_share) begin
          align_in_strm0.valid = dma_rd_strm1_i.valid;
          align_in_strm1 = dma_rd_strm1_i;
          route_dma_rd_ready1_o = align_in_ready;
        end else if (seq_owns_dma) begin
          align_in_strm0 = dma_rd_strm0_i;
          route_dma_rd_ready0_o = align_in_ready;
        end
      end
      default: ;
    endcase
    if (!seq_owns_dma) route_dma_rd_ready0_o = host_dma_ready_i;
    if (rs_from_scratch) scratch_rd_ready = rs_scratch_ready_i;
    if (cmp_from_scratch) scratch_rd_ready = cmp_scratch_ready_i;
    if (seq_route_cfg_i.acc_to_cmp) acc_rd_ready = cmp_acc_ready_i;
  end

  // message words into the reed-solomon encoder
  assign rs_from_scratch = seq_route_cfg_i.scratch_to_rs && (align_src != SrcScratch);
  assign scratch_rs_strm0_o = rs_from_scratch ? scratch_rd_strm0 : '0;
  assign scratch_rs_strm1_o = rs_from_scratch ? scratch_rd_strm1 : '0;

  // K words of encapsulation into the compare unit's output register, and the computed words of a
  // compare
  assign cmp_from_scratch = seq_route_cfg_i.scratch_to_cmp && (align_src != SrcScratch);
  assign scratch_cmp_strm0_o = cmp_from_scratch ? scratch_rd_strm0 : '0;
  assign scratch_cmp_strm1_o = cmp_from_scratch ? scratch_rd_strm1 : '0;
  // the computed words carry the received field's strobes, which end with its last byte
  logic [StrbW-1:0] cmp_last_strb;
  assign cmp_last_strb = (seq_route_cfg_i.align_bytes[2:0] == '0) ? '1
      : ~({StrbW{1'b1}} << seq_route_cfg_i.align_bytes[2:0]);

  always_comb begin
    acc_cmp_strm0_o = '0;
    acc_cmp_strm1_o = '0;
    if (seq_route_cfg_i.acc_to_cmp) begin
      acc_cmp_strm0_o = acc_rd_strm0;
      acc_cmp_strm1_o = acc_rd_strm1;
      if (acc_rd_strm0.last) begin
        acc_cmp_strm0_o.strb = acc_rd_strm0.strb & cmp_last_strb;
        acc_cmp_strm1_o.strb = acc_rd_strm1.strb & cmp_last_strb;
      end
    end
  end

  dpk_route_align u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (en),
      .clear_i     (seq_route_clear_i),
      .start_i     (seq_route_start_i && align_used),
      .in_offset_i (seq_route_cfg_i.align_in_offset),
      .out_offset_i(seq_route_cfg_i.align_out_offset),
      .bytes_i     (seq_route_cfg_i.align_bytes),
      .done_o      (align_done),
      .in_strm0_i  (align_in_strm0),
      .in_strm1_i  (align_in_strm1),
      .in_ready_o  (align_in_ready),
      .out_strm0_o (align_out_strm0),
      .out_strm1_o (align_out_strm1),
      .out_ready_i (align_out_ready)
  );

  // with several sinks a word moves only when all take it, so each sees valid only while the
  // others are ready; the dense and ciphertext writers always take a word
  logic write_share1, absorb_ready, write_ready, scratch_ready, xor_ready, cmp_ready;
  logic absorb_others, write_others, dense_others, scratch_others, ct_others, xor_others;
  logic cmp_others;
  logic xor_phase_q;

  always_comb begin
    unique case (seq_route_cfg_i.dma_wr_src)
      SrcScratch: write_share1 = seq_route_cfg_i.scratch_rd_pass == PassShare1;
      SrcCmp: write_share1 = seq_route_cfg_i.dma_share;
      default: write_share1 = seq_route_cfg_i.acc_rd_pass == PassShare1;
    endcase
  end
  assign absorb_ready = !to_absorb || keccak_abs_ready_i;
  assign write_ready = !to_write || (write_share1 ? dma_wr_ready1_i : dma_wr_ready0_i);
  assign scratch_ready = !to_scratch || (scratch_wr_busy_q && !seq_route_zero_i);
  assign xor_ready = !to_acc_xor || xor_phase_q;
  assign cmp_ready = !to_cmp || cmp_ct_ready_i;

  assign absorb_others = write_ready && scratch_ready && xor_ready && cmp_ready;
  assign write_others = absorb_ready && scratch_ready && xor_ready && cmp_ready;
  assign dense_others = absorb_ready && write_ready && scratch_ready && xor_ready && cmp_ready;
  assign scratch_others = absorb_ready && write_ready && xor_ready && cmp_ready;
  assign ct_others = dense_others;
  assign xor_others = absorb_ready && write_ready && scratch_ready && cmp_ready;
  assign cmp_others = absorb_ready && write_ready && scratch_ready && xor_ready;
  assign align_out_ready = absorb_ready && write_ready && scratch_ready && xor_ready && cmp_ready;

  // received words of a compare
  always_comb begin
    ct_cmp_strm_o = '0;
    if (to_cmp) begin
      ct_cmp_strm_o = align_out_strm0;
      ct_cmp_strm_o.valid = align_out_strm0.valid && cmp_others;
    end
  end

  // keccak absorb
  always_comb begin
    route_keccak_abs_strm0_o = '0;
    route_keccak_abs_strm1_o = '0;
    if (to_absorb) begin
      route_keccak_abs_strm0_o = align_out_strm0;
      route_keccak_abs_strm1_o = align_out_strm1;
      route_keccak_abs_strm0_o.valid = align_out_strm0.valid && absorb_others;
      route_keccak_abs_strm1_o.valid = align_out_strm1.valid && absorb_others;
    end
  end

  assign dma_host_strm_o = seq_owns_dma ? dpk_strm_t'('0) : dma_rd_strm0_i;

  // dma write data, share 1 on its own stream
  always_comb begin
    route_dma_wr_strm0_o = '0;
    route_dma_wr_strm1_o = '0;
    dma_host_ready_o = 1'b0;
    if (!seq_owns_dma) begin
      route_dma_wr_strm0_o = host_dma_strm_i;
      dma_host_ready_o = dma_wr_ready0_i;
    end else if (to_write) begin
      if (write_share1) begin
        route_dma_wr_strm1_o = align_out_strm1;
        route_dma_wr_strm1_o.valid = align_out_strm1.valid && write_others;
      end else begin
        route_dma_wr_strm0_o = align_out_strm0;
        route_dma_wr_strm0_o.valid = align_out_strm0.valid && write_others;
      end
    end
  end

  // dense writer, public words into every active lane, bits at and above n of the last word
  // cleared
  logic dense_wr_valid;
  logic [DenseAddrW-1:0] dense_wr_addr_q;
  logic [WordW-1:0] dense_wr_mask, dense_wr_data;

  assign dense_wr_valid = en && to_dense && align_out_strm0.valid && dense_others;
  assign dense_wr_mask = (align_out_strm0.last && (seq_route_cfg_i.dense_tail != '0))
                       ? ~({WordW{1'b1}} << seq_route_cfg_i.dense_tail) : {WordW{1'b1}};
  assign dense_wr_data = align_out_strm0.data & dense_wr_mask;

  logic dense_wr_en;
  assign dense_wr_en = en && (seq_route_start_i || seq_route_clear_i || dense_wr_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dense_wr_addr_q <= '0;
    else if (dense_wr_en)
      dense_wr_addr_q <= (seq_route_start_i || seq_route_clear_i) ? '0 : dense_wr_addr_q + 1'b1;
  end

  // ciphertext writer, the buffer word for word from address 0
  logic [CtAddrW-1:0] ct_wr_addr_q;
  logic ct_wr_en;

  assign ct_wr_valid = en && to_ct && align_out_strm0.valid && ct_others;
  assign ct_wr_en = en && (seq_route_start_i || seq_route_clear_i || ct_wr_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ct_wr_addr_q <= '0;
    else if (ct_wr_en)
      ct_wr_addr_q <= (seq_route_start_i || seq_route_clear_i) ? '0 : ct_wr_addr_q + 1'b1;
  end

  // public words added into accumulator share 0, a read then a write for each word
  logic [AccAddrW-1:0] xor_addr_q;
  logic xor_read, xor_write, xor_en;

  assign xor_read = en && to_acc_xor && !xor_phase_q && align_out_strm0.valid && xor_others;
  assign xor_write = en && to_acc_xor && xor_phase_q && align_out_strm0.valid && xor_others;
  assign xor_en = en && (seq_route_start_i || seq_route_clear_i || xor_read || xor_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xor_phase_q <= 1'b0;
      xor_addr_q  <= '0;
    end else if (xor_en) begin
      if (seq_route_start_i || seq_route_clear_i) begin
        xor_phase_q <= 1'b0;
        xor_addr_q  <= '0;
      end else begin
        xor_phase_q <= xor_read;
        if (xor_write) xor_addr_q <= xor_addr_q + 1'b1;
      end
    end
  end

  // The first four words of a key squeeze go to the compare unit and the rest to the scratch, split
  // by a word count that rests at four outside a key squeeze. No word goes to the compare unit in
  // the start cycle, which resets the count, just as the scratch writer takes none before it is
  // armed.
  logic [CmpKeyCountW-1:0] sqz_cmp_count_q;
  logic sqz_to_cmp, sqz_cmp_open, sqz_cmp_take, sqz_cmp_en;

  assign sqz_to_cmp = seq_route_cfg_i.keccak_to_cmp
      && (sqz_cmp_count_q != CmpKeyCountW'(CmpKeyWords));
  assign sqz_cmp_open = en && !seq_route_start_i;
  assign sqz_cmp_take = sqz_cmp_open && sqz_to_cmp && keccak_sqz_strm0_i.valid
      && cmp_keccak_ready_i;
  assign sqz_cmp_en = en && (seq_route_start_i || seq_route_clear_i || sqz_cmp_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sqz_cmp_count_q <= CmpKeyCountW'(CmpKeyWords);
    else if (sqz_cmp_en) begin
      if (seq_route_start_i && !seq_route_clear_i && seq_route_cfg_i.keccak_to_cmp)
        sqz_cmp_count_q <= '0;
      else if (seq_route_start_i || seq_route_clear_i)
        sqz_cmp_count_q <= CmpKeyCountW'(CmpKeyWords);
      else sqz_cmp_count_q <= sqz_cmp_count_q + 1'b1;
    end
  end

  // squeeze and draw sinks
  always_comb begin
    scratch_wr_strm0 = '0;
    scratch_wr_strm1 = '0;
    keccak_samp_strm0_o = '0;
    keccak_samp_strm1_o = '0;
    keccak_cmp_strm0_o = '0;
    keccak_cmp_strm1_o = '0;
    sqz_ready_o = 1'b0;
    draw_prng_ready_o = 1'b0;
    scratch_rs_ready_o = 1'b0;
    unique case (seq_route_cfg_i.scratch_src)
      SrcKeccak: begin
        if (!sqz_to_cmp) begin
          scratch_wr_strm0 = keccak_sqz_strm0_i;
          scratch_wr_strm1 = keccak_sqz_strm1_i;
          sqz_ready_o = en && scratch_wr_busy_q && !seq_route_zero_i;
        end
      end
      SrcDraw: begin
        scratch_wr_strm0  = prng_draw_strm0_i;
        scratch_wr_strm1  = prng_draw_strm1_i;
        draw_prng_ready_o = en && scratch_wr_busy_q && !seq_route_zero_i;
      end
      SrcRs: begin
        scratch_wr_strm0   = rs_scratch_strm0_i;
        scratch_wr_strm1   = rs_scratch_strm1_i;
        scratch_rs_ready_o = en && scratch_wr_busy_q && !seq_route_zero_i;
      end
      SrcDma: begin
        scratch_wr_strm0 = align_out_strm0;
        scratch_wr_strm1 = align_out_strm1;
        scratch_wr_strm0.valid = align_out_strm0.valid && scratch_others;
        scratch_wr_strm1.valid = align_out_strm1.valid && scratch_others;
      end
      default: begin
        if (!sqz_to_cmp) begin
          keccak_samp_strm0_o = keccak_sqz_strm0_i;
          keccak_samp_strm1_o = keccak_sqz_strm1_i;
          sqz_ready_o = samp_keccak_ready_i;
        end
      end
    endcase
    if (sqz_to_cmp && sqz_cmp_open) begin
      keccak_cmp_strm0_o = keccak_sqz_strm0_i;
      keccak_cmp_strm1_o = keccak_sqz_strm1_i;
      sqz_ready_o = cmp_keccak_ready_i;
    end
  end

  // scratch writer
  assign scratch_wr_valid = en && scratch_wr_busy_q && scratch_wr_strm0.valid && !seq_route_zero_i;

  logic scratch_wr_en;
  assign scratch_wr_en = en && (seq_route_start_i || seq_route_clear_i || scratch_wr_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_wr_busy_q <= 1'b0;
      scratch_wr_addr_q <= '0;
    end else if (scratch_wr_en) begin
      if (seq_route_clear_i) begin
        scratch_wr_busy_q <= 1'b0;
        scratch_wr_addr_q <= '0;
      end else if (seq_route_start_i) begin
        scratch_wr_busy_q <= seq_route_cfg_i.scratch_src != SrcNone;
        scratch_wr_addr_q <= seq_route_cfg_i.scratch_wr_base;
      end else begin
        scratch_wr_addr_q <= scratch_wr_addr_q + 1'b1;
        if (scratch_wr_strm0.last) scratch_wr_busy_q <= 1'b0;
      end
    end
  end

  assign scratch_wr_done = scratch_wr_valid && scratch_wr_strm0.last;

  // step completion of the agents
  logic [4:0] agents_q;
  logic agents_armed_q;
  logic [4:0] agents_left;
  assign agents_left = agents_q & ~{
    ct_rd_done, align_done, acc_rd_done, scratch_wr_done, scratch_rd_done
  };

  logic agents_en;
  assign agents_en = en && (seq_route_start_i || seq_route_clear_i || agents_armed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agents_q <= '0;
      agents_armed_q <= 1'b0;
    end else if (agents_en) begin
      if (seq_route_clear_i) begin
        agents_q <= '0;
        agents_armed_q <= 1'b0;
      end else if (seq_route_start_i) begin
        agents_q <= {
          ct_reader_used,
          align_used,
          acc_reader_used,
          seq_route_cfg_i.scratch_src != SrcNone,
          seq_route_cfg_i.scratch_rd_words != '0
        };
        agents_armed_q <= 1'b1;
      end else begin
        agents_q <= agents_left;
        if (agents_left == '0) agents_armed_q <= 1'b0;
      end
    end
  end

  assign route_seq_done_o = en && agents_armed_q && (agents_left == '0);

  // scratch rams
  logic zero_scratch, zero_coef, zero_acc, zero_dense, zero_ct;
  assign zero_scratch = seq_route_zero_i && (seq_route_zero_addr_i < CtAddrW'(ScratchDepth));
  assign zero_coef = seq_route_zero_i && (seq_route_zero_addr_i < CtAddrW'(CoefDepth));
  assign zero_acc = seq_route_zero_i && (seq_route_zero_addr_i < CtAddrW'(AccDepth));
  assign zero_dense = seq_route_zero_i && seq_route_zero_all_i
      && (seq_route_zero_addr_i < CtAddrW'(DenseDepth));
  assign zero_ct = seq_route_zero_i && seq_route_zero_all_i;

  always_comb begin
    scratch0_req_o = '0;
    scratch1_req_o = '0;
    if (seq_route_flush_i) begin
      scratch0_req_o = '{cs: 1'b1, we: 1'b0, addr: '0, wdata: '0};
      scratch1_req_o = scratch0_req_o;
    end else if (zero_scratch) begin
      scratch0_req_o = '{
          cs: 1'b1,
          we: 1'b1,
          addr: seq_route_zero_addr_i[ScratchAddrW-1:0],
          wdata: '0
      };
      scratch1_req_o = scratch0_req_o;
    end else if (scratch_wr_valid) begin
      // a share-1 read leaves the share-0 scratch alone
      if (!(to_scratch && seq_route_cfg_i.dma_share)) begin
        scratch0_req_o = '{
            cs: 1'b1,
            we: 1'b1,
            addr: scratch_wr_addr_q,
            wdata: scratch_wr_strm0.data
        };
      end
      scratch1_req_o = '{
          cs: 1'b1,
          we: 1'b1,
          addr: scratch_wr_addr_q,
          wdata: scratch_wr_strm1.data
      };
    end else begin
      scratch0_req_o = '{cs: scratch_rd_cs0, we: 1'b0, addr: scratch_rd_addr, wdata: '0};
      scratch1_req_o = '{cs: scratch_rd_cs1, we: 1'b0, addr: scratch_rd_addr, wdata: '0};
    end
  end

  // coefficient rams
  always_comb begin
    coef0_req_o = '0;
    coef1_req_o = '0;
    if (seq_route_flush_i) begin
      coef0_req_o = '{cs: 1'b1, we: 1'b0, addr: '0, wdata: '0};
      coef1_req_o = coef0_req_o;
    end else if (zero_coef) begin
      coef0_req_o = '{cs: 1'b1, we: 1'b1, addr: seq_route_zero_addr_i[CoefAddrW-1:0], wdata: '0};
      coef1_req_o = coef0_req_o;
    end else if (seq_all_en_i[UnitSamp]) begin
      coef0_req_o = samp_coef0_req_i;
      coef1_req_o = samp_coef1_req_i;
    end else if (seq_route_cfg_i.coef_to_mul && seq_all_en_i[UnitMul]) begin
      coef0_req_o = mul_coef0_req_i;
      coef1_req_o = mul_coef1_req_i;
    end
  end

  // dense rams, one per lane
  always_comb begin
    for (int lane = 0; lane < MaxLanes; lane++) begin
      dense_req_o[lane] = '0;
      if (seq_route_flush_i && seq_route_zero_all_i) begin
        dense_req_o[lane] = '{cs: 1'b1, we: 1'b0, addr: '0, wdata: '0};
      end else if (zero_dense) begin
        dense_req_o[lane] = '{
            cs: 1'b1,
            we: 1'b1,
            addr: seq_route_zero_addr_i[DenseAddrW-1:0],
            wdata: '0
        };
      end else if (seq_route_cfg_i.dense_from_samp && seq_all_en_i[UnitSamp]) begin
        if (seq_route_cfg_i.lanes[lane]) dense_req_o[lane] = samp_dense_req_i;
      end else if (dense_wr_valid) begin
        if (seq_route_cfg_i.lanes[lane]) begin
          dense_req_o[lane] = '{
              cs: 1'b1,
              we: 1'b1,
              addr: dense_wr_addr_q,
              wdata: dense_wr_data
          };
        end
      end else if (seq_route_cfg_i.dense_to_mul && seq_all_en_i[UnitMul]) begin
        dense_req_o[lane] = mul_dense_req_i[lane];
      end
    end
  end

  // accumulator rams
  always_comb begin
    acc0_rd_o = '0;
    acc1_rd_o = '0;
    acc0_wr_o = '0;
    acc1_wr_o = '0;
    if (seq_route_flush_i) begin
      acc0_rd_o = '{cs: 1'b1, addr: '0};
      acc1_rd_o = acc0_rd_o;
    end else if (zero_acc) begin
      acc0_wr_o = '{cs: 1'b1, addr: seq_route_zero_addr_i[AccAddrW-1:0], wdata: '0};
      acc1_wr_o = acc0_wr_o;
    end else if (seq_route_cfg_i.acc_to_mul && seq_all_en_i[UnitMul]) begin
      acc0_rd_o = mul_acc0_rd_i;
      acc1_rd_o = mul_acc1_rd_i;
      acc0_wr_o = mul_acc0_wr_i;
      acc1_wr_o = mul_acc1_wr_i;
    end else if (seq_all_en_i[UnitRm]) begin
      acc0_rd_o = rm_acc0_rd_i;
      acc1_rd_o = rm_acc1_rd_i;
      acc0_wr_o = rm_acc0_wr_i;
      acc1_wr_o = rm_acc1_wr_i;
    end else if (to_acc_xor) begin
      acc0_rd_o = '{cs: xor_read, addr: xor_addr_q};
      acc0_wr_o = '{
          cs: xor_write,
          addr: xor_addr_q,
          wdata: xor_write ? acc0_rdata_i ^ align_out_strm0.data : '0
      };
    end else begin
      acc0_rd_o = '{cs: acc_rd_cs0, addr: acc_rd_addr};
      acc1_rd_o = '{cs: acc_rd_cs1, addr: acc_rd_addr};
    end
  end

  // ciphertext ram, public, zeroized after reset, after an alarm and before a decapsulation key leaves
  always_comb begin
    ct_req_o = '0;
    if (seq_route_flush_i && seq_route_zero_all_i)
      ct_req_o = '{cs: 1'b1, we: 1'b0, addr: '0, wdata: '0};
    else if (zero_ct) ct_req_o = '{cs: 1'b1, we: 1'b1, addr: seq_route_zero_addr_i, wdata: '0};
    else if (ct_wr_valid)
      ct_req_o = '{cs: 1'b1, we: 1'b1, addr: ct_wr_addr_q, wdata: align_out_strm0.data};
    else if (ct_rd_cs) ct_req_o = '{cs: 1'b1, we: 1'b0, addr: ct_rd_addr, wdata: '0};
  end

endmodule
