module dpk_seq_rom
  import dpk_pkg::*;
  import dpk_seq_pkg::*;
(
    input  dpk_opcode_e           opcode_i,
    input  logic                  supplied_i,
    input  logic                  ks_std_i,
    input  logic        [PcW-1:0] pc_i,
    input  logic        [PcW-1:0] scan_i,
    output logic                  valid_o,
    output logic        [PcW-1:0] scan_o,
    output dpk_step_t             step_o
);

  localparam dpk_unit_vec_t EnPrng = dpk_unit_vec_t'(1) << UnitPrng;
  localparam dpk_unit_vec_t EnKeccak = dpk_unit_vec_t'(1) << UnitKeccak;
  localparam dpk_unit_vec_t EnConv = dpk_unit_vec_t'(1) << UnitConv;
  localparam dpk_unit_vec_t EnSamp = dpk_unit_vec_t'(1) << UnitSamp;
  localparam dpk_unit_vec_t EnMul = dpk_unit_vec_t'(1) << UnitMul;
  localparam dpk_unit_vec_t EnRm = dpk_unit_vec_t'(1) << UnitRm;
  localparam dpk_unit_vec_t EnRs = dpk_unit_vec_t'(1) << UnitRs;
  localparam dpk_unit_vec_t EnCmp = dpk_unit_vec_t'(1) << UnitCmp;
  localparam dpk_unit_vec_t EnDma = dpk_unit_vec_t'(1) << UnitDma;
  localparam dpk_unit_vec_t EnRoute = dpk_unit_vec_t'(1) << UnitRoute;

  function automatic dpk_step_t step_idle();
    dpk_step_t step;
    step = '0;
    step.absorb_src = SrcNone;
    step.scratch_src = SrcNone;
    step.dma_wr_src = SrcNone;
    step.scratch_rd_pass = PassBoth;
    step.acc_rd_pass = PassBoth;
    step.cmp_mode = CmpInit;
    step.cmp_pass = CmpPassA;
    return step;
  endfunction

  function automatic dpk_step_t step_when(input dpk_step_t step, input dpk_job_cond_e cond);
    dpk_step_t when;
    when = step;
    when.job_cond = cond;
    return when;
  endfunction

  // entropy into the scratch
  function automatic dpk_step_t step_draw(input logic [ScratchAddrW-1:0] slot, input dpk_len_e len,
                                          input logic secret);
    dpk_step_t step;
    step = step_idle();
    step.en = EnPrng | EnRoute;
    step.start = EnPrng | EnRoute;
    step.wait_done = EnRoute;
    step.draw_len = len;
    step.draw_secret = secret;
    step.scratch_src = SrcDraw;
    step.scratch_wr_base = slot;
    return step;
  endfunction

  // a scratch field to its place in a memory buffer
  function automatic dpk_step_t step_write_scratch(input dpk_buf_e buffer, input dpk_field_e field,
                                                   input dpk_pass_e pass);
    dpk_step_t step;
    step = step_idle();
    step.en = EnDma | EnRoute;
    step.start = EnDma | EnRoute;
    step.wait_done = EnDma | EnRoute;
    step.dma_write = 1'b1;
    step.dma_share = (pass == PassShare1);
    step.dma_buf = buffer;
    step.field = field;
    step.dma_wr_src = SrcScratch;
    step.scratch_rd_pass = pass;
    return step;
  endfunction

  // a field of ek into H(ek) and its internal copy. The first field starts the hash over both
  // fields, and the sponge is kept enabled and uncleared into the squeeze step.
  function automatic dpk_step_t step_read_ek(input logic [2:0] position);
    dpk_step_t step;
    step = step_idle();
    step.en = EnPrng | EnKeccak | EnDma | EnRoute;
    step.start = (position == 3'd0) ? (EnKeccak | EnDma | EnRoute) : (EnDma | EnRoute);
    step.wait_done = EnDma | EnRoute;
    step.keccak_absorb_len = LenInH;
    step.keccak_dom = DomH;
    step.keccak_squeeze_len = LenHash;
    step.keccak_public = 1'b1;
    step.keccak_keep = 1'b1;
    step.dma_buf = BufEk;
    step.field_by_order = 1'b1;
    step.field_position = position;
    step.ek_read = 1'b1;
    step.absorb_src = SrcDma;
    return step;
  endfunction

  // squeeze of a hash started in earlier steps
  function automatic dpk_step_t step_squeeze(input logic [ScratchAddrW-1:0] slot);
    dpk_step_t step;
    step = step_idle();
    step.en = EnPrng | EnKeccak | EnRoute;
    step.start = EnRoute;
    step.wait_done = EnKeccak | EnRoute;
    step.scratch_src = SrcKeccak;
    step.scratch_wr_base = slot;
    return step;
  endfunction

  // h from seed_ek into the dense rams
  function automatic dpk_step_t step_sample_h();
    dpk_step_t step;
    step = step_idle();
    step.en = EnPrng | EnKeccak | EnSamp | EnRoute;
    step.start = EnKeccak | EnSamp | EnRoute;
    step.wait_done = EnKeccak | EnSamp;
    step.keccak_absorb_len = LenSeed;
    step.keccak_dom = DomXof;
    step.keccak_squeeze_len = LenDense;
    step.keccak_public = 1'b1;
    step.samp_mode = SampVect;
    step.absorb_src = SrcScratch;
    step.field = FieldSeedEk;
    step.dense_from_samp = 1'b1;
    return step;
  endfunction

  // sparse product with a second sparse vector inserted, over the weight omega_r
  function automatic dpk_step_t step_product_r(input dpk_coef_base_e inserted);
    dpk_step_t step;
    step = step_idle();
    step.en = EnPrng | EnConv | EnMul | EnRoute;
    step.start = EnMul;
    step.wait_done = EnMul;
    step.mul_sparse1 = CoefZero;
    step.mul_sparse2 = inserted;
    step.mul_weight_r = 1'b1;
    step.mul_insert = 1'b1;
    return step;
  endfunction

  // one hash input field, from the scratch or the ciphertext ram, at its place in the programmed
  // order of G or J
  function automatic dpk_step_t step_absorb(input dpk_dom_e hash, input logic [2:0] position);
    dpk_step_t step;
    step = step_idle();
    step.en = EnPrng | EnKeccak | EnRoute;
    step.start = (position == 3'd0) ? (EnKeccak | EnRoute) : EnRoute;
    step.wait_done = EnRoute;
    step.keccak_absorb_len = (hash == DomG) ? LenInG : LenInJ;
    step.keccak_dom = hash;
    step.keccak_squeeze_len = (hash == DomG) ? LenHash2 : LenHash;
    step.keccak_keep = 1'b1;
    step.field_by_order = 1'b1;
    step.field_position = position;
    step.absorb_src = SrcScratch;
    return step;
  endfunction

  // r2, e and r1 from the theta stream
  function automatic dpk_step_t step_sample_r();
    dpk_step_t step;
    step = step_idle();
    step.en = EnPrng | EnKeccak | EnConv | EnSamp | EnRoute;
    step.start = EnKeccak | EnSamp | EnRoute;
    step.wait_done = EnSamp;
    step.keccak_absorb_len = LenHash;
    step.keccak_dom = DomXof;
    step.keccak_squeeze_len = LenNone;
    step.samp_mode = SampFixedWeight;
    step.samp_vectors = 2'd3;
    step.samp_weight_r = 1'b1;
    step.samp_base = CoefZero;
    step.absorb_src = SrcScratch;
    step.field = FieldTheta;
    return step;
  endfunction

  // Encode(m) added into the accumulator
  function automatic dpk_step_t step_encode();
    dpk_step_t step;
    step = step_idle();
    step.en = EnRm | EnRs | EnRoute;
    step.start = EnRm | EnRs | EnRoute;
    step.wait_done = EnRm | EnRs | EnRoute;
    step.rm_mode = RmEncode;
    step.rs_mode = RsEncode;
    step.field = FieldMsg;
    return step;
  endfunction

  // a compare unit command that moves no stream
  function automatic dpk_step_t step_cmp(input dpk_cmp_mode_e mode, input dpk_cmp_pass_e pass);
    dpk_step_t step;
    step = step_idle();
    step.en = EnPrng | EnCmp | EnRoute;
    step.start = EnCmp;
    step.wait_done = EnCmp;
    step.cmp_mode = mode;
    step.cmp_pass = pass;
    return step;
  endfunction

  // one pass over v or u, the received words against the accumulator
  function automatic dpk_step_t step_compare(input dpk_field_e field, input dpk_cmp_pass_e pass);
    dpk_step_t step;
    step = step_cmp(CmpWords, pass);
    step.start = EnCmp | EnRoute;
    step.wait_done = EnCmp | EnRoute;
    step.field = field;
    return step;
  endfunction

  // squeeze into a key register of dpk_cmp, the rest of G's squeeze (theta') into the scratch
  function automatic dpk_step_t step_squeeze_key(input dpk_cmp_mode_e mode);
    dpk_step_t step;
    step = step_squeeze(SlotDecapsTheta);
    step.en = step.en | EnCmp;
    step.start = step.start | EnCmp;
    step.wait_done = step.wait_done | EnCmp;
    step.cmp_mode = mode;
    if (mode == CmpKeyBar) begin
      step.scratch_src = SrcNone;
      step.scratch_wr_base = '0;
    end
    return step;
  endfunction

  // K to its two share buffers, then to the key port, each skipped when the descriptor does not
  // ask for it; the last ends the program. Encapsulation takes K from the scratch.
  function automatic dpk_step_t step_deliver(input logic [1:0] index);
    dpk_step_t step;
    unique case (index)
      2'd0: begin
        step = step_write_scratch(BufKey0, FieldKey, PassShare0);
        step.key_cond = KeyToMem;
      end
      2'd1: begin
        step = step_write_scratch(BufKey1, FieldKey, PassShare1);
        step.key_cond = KeyToMem;
      end
      default: begin
        step = step_idle();
        step.en = EnCmp | EnRoute;
        step.start = EnCmp | EnRoute;
        step.wait_done = EnCmp | EnRoute;
        step.cmp_mode = CmpKeyLoad;
        step.field = FieldKey;
        step.key_cond = KeyToPort;
        step.last = 1'b1;
      end
    endcase
    return step;
  endfunction

  // Decapsulation delivers K from dpk_cmp's output register, and only once every ram and the
  // scratch have been zeroized.
  function automatic dpk_step_t step_deliver_selected(input logic [1:0] index);
    dpk_step_t step;
    step = step_idle();
    step.after_zero = 1'b1;
    if (index == 2'd2) begin
      step.en = EnCmp | EnRoute;
      step.start = EnCmp;
      step.wait_done = EnCmp;
      step.cmp_mode = CmpKeyOut;
      step.key_cond = KeyToPort;
    end else begin
      step.en = EnCmp | EnDma | EnRoute;
      step.start = EnCmp | EnDma | EnRoute;
      step.wait_done = EnCmp | EnDma | EnRoute;
      step.cmp_mode = CmpKeyWrite;
      step.dma_write = 1'b1;
      step.dma_share = index[0];
      step.dma_buf = index[0] ? BufKey1 : BufKey0;
      step.field = FieldKey;
      step.dma_wr_src = SrcCmp;
      step.key_cond = KeyToMem;
    end
    return step;
  endfunction

  // zeroization of every ram and the scratch, the clear and sweep of the job end with dpk_cmp left
  // out, because it holds the key
  function automatic dpk_step_t step_zeroize();
    dpk_step_t step;
    step = step_idle();
    step.en = EnDma | EnRoute;
    step.clear = EnDma | EnPrng | EnKeccak | EnConv | EnSamp | EnMul | EnRm | EnRs | EnRoute;
    step.zeroize = 1'b1;
    return step;
  endfunction

  // clear of the key's last holders, which ends the program
  function automatic dpk_step_t step_clear_key();
    dpk_step_t step;
    step = step_idle();
    step.en = EnCmp | EnDma | EnRoute;
    step.clear = EnCmp | EnDma | EnRoute;
    step.last = 1'b1;
    return step;
  endfunction

  // a share of a dk field into the scratch
  function automatic dpk_step_t step_read_dk(input logic share, input dpk_field_e field,
                                             input logic [ScratchAddrW-1:0] slot);
    dpk_step_t step;
    step = step_idle();
    step.en = EnDma | EnRoute;
    step.start = EnDma | EnRoute;
    step.wait_done = EnDma | EnRoute;
    step.dma_share = share;
    step.dma_buf = share ? BufDk1 : BufDk0;
    step.field = field;
    step.scratch_src = SrcDma;
    step.scratch_wr_base = slot;
    return step;
  endfunction

  // a recombined accumulator field to the ciphertext
  function automatic dpk_step_t step_write_acc(input dpk_field_e field);
    dpk_step_t step;
    step = step_idle();
    step.en = EnDma | EnRoute;
    step.start = EnDma | EnRoute;
    step.wait_done = EnDma | EnRoute;
    step.dma_write = 1'b1;
    step.dma_buf = BufCt;
    step.field = field;
    step.dma_wr_src = SrcAcc;
    step.acc_rd_pass = PassRecomb;
    return step;
  endfunction

  function automatic dpk_step_t keygen_step(input logic [PcW-1:0] pc, input logic ks_std);
    dpk_step_t step;
    step = step_idle();
    unique case (pc)
      // seed_KEM and sigma, drawn
      6'd0: step = step_when(step_draw(SlotSeedKem, LenSeed, 1'b1), CondDrawn);
      6'd1: step = step_when(step_draw(SlotSigma, LenSigma, 1'b1), CondDrawnSigma);

      // or read from their dk fields, share 0 then share 1
      6'd2: step = step_when(step_read_dk(1'b0, FieldSeedKem, SlotSeedKem), CondSupplied);
      6'd3: step = step_when(step_read_dk(1'b0, FieldSigma, SlotSigma), CondSuppliedSigma);
      6'd4: step = step_when(step_read_dk(1'b1, FieldSeedKem, SlotSeedKem), CondSupplied);
      6'd5: step = step_when(step_read_dk(1'b1, FieldSigma, SlotSigma), CondSuppliedSigma);

      // seed_PKE and sigma from XOF(seed_KEM)
      6'd6: begin
        step.en = EnPrng | EnKeccak | EnRoute;
        step.start = EnKeccak | EnRoute;
        step.wait_done = EnKeccak | EnRoute;
        step.keccak_absorb_len = LenSeed;
        step.keccak_dom = DomXof;
        step.keccak_squeeze_len = LenSeedSigma;
        step.job_cond = CondKsStd;
        step.absorb_src = SrcScratch;
        step.field = FieldSeedKem;
        step.scratch_src = SrcKeccak;
        step.scratch_wr_base = SlotKeygenSeedPke;
      end

      // seed_dk and seed_ek from seed_KEM, or from seed_PKE
      6'd7: begin
        step.en = EnPrng | EnKeccak | EnRoute;
        step.start = EnKeccak | EnRoute;
        step.wait_done = EnKeccak | EnRoute;
        step.keccak_absorb_len = LenSeed;
        step.keccak_dom = DomI;
        step.keccak_squeeze_len = LenSeed2;
        step.absorb_src = SrcScratch;
        step.field = ks_std ? FieldSeedPke : FieldSeedKem;
        step.scratch_src = SrcKeccak;
        step.scratch_wr_base = SlotSeedDk;
      end

      // y then x from the seed_dk stream
      6'd8: begin
        step.en = EnPrng | EnKeccak | EnConv | EnSamp | EnRoute;
        step.start = EnKeccak | EnSamp | EnRoute;
        step.wait_done = EnSamp;
        step.keccak_absorb_len = LenSeed;
        step.keccak_dom = DomXof;
        step.keccak_squeeze_len = LenNone;
        step.samp_mode = SampFixedWeightRej;
        step.samp_vectors = 2'd2;
        step.samp_base = CoefZero;
        step.absorb_src = SrcScratch;
        step.field = FieldSeedDk;
      end

      // h from seed_ek into the dense rams
      6'd9: step = step_sample_h();

      // s = x + h*y
      6'd10: begin
        step.en = EnPrng | EnConv | EnMul | EnRoute;
        step.start = EnMul;
        step.wait_done = EnMul;
        step.mul_sparse1 = CoefZero;
        step.mul_sparse2 = CoefOmega;
        step.mul_insert = 1'b1;
      end

      // ek fields
      6'd11: step = step_write_scratch(BufEk, FieldSeedEk, PassRecomb);
      6'd12: begin
        step.en = EnDma | EnRoute;
        step.start = EnDma | EnRoute;
        step.wait_done = EnDma | EnRoute;
        step.dma_write = 1'b1;
        step.dma_buf = BufEk;
        step.field = FieldS;
        step.dma_wr_src = SrcAcc;
        step.acc_rd_pass = PassRecomb;
      end

      // dk share fields
      6'd13:   step = step_write_scratch(BufDk0, FieldSeedDk, PassShare0);
      6'd14:   step = step_write_scratch(BufDk0, FieldSigma, PassShare0);
      6'd15:   step = step_write_scratch(BufDk0, FieldSeedKem, PassShare0);
      6'd16:   step = step_write_scratch(BufDk1, FieldSeedDk, PassShare1);
      6'd17:   step = step_write_scratch(BufDk1, FieldSigma, PassShare1);
      6'd18: begin
        step = step_write_scratch(BufDk1, FieldSeedKem, PassShare1);
        step.last = 1'b1;
      end
      default: step = step_idle();
    endcase
    return step;
  endfunction

  function automatic dpk_step_t encaps_step(input logic [PcW-1:0] pc);
    dpk_step_t step;
    step = step_idle();
    unique case (pc)
      // m and the salt, drawn
      6'd0: step = step_when(step_draw(SlotMsg, LenMsg, 1'b1), CondDrawn);
      6'd1: step = step_when(step_draw(SlotSalt, LenSalt, 1'b0), CondDrawn);

      // or m read from its two share buffers and the salt from the public one
      6'd2: step = step_when(step_read_dk(1'b0, FieldMsg, SlotMsg), CondSupplied);
      6'd3: step = step_when(step_read_dk(1'b1, FieldMsg, SlotMsg), CondSupplied);
      6'd4: begin
        step = step_when(step_read_dk(1'b0, FieldSalt, SlotSalt), CondSupplied);
        step.dma_buf = BufSupp;
      end

      // ek once, into H(ek), the dense rams and the scratch
      6'd5: step = step_read_ek(3'd0);
      6'd6: step = step_read_ek(3'd1);
      6'd7: step = step_squeeze(SlotHashEk);

      // K and theta
      6'd8:  step = step_absorb(DomG, 3'd0);
      6'd9:  step = step_absorb(DomG, 3'd1);
      6'd10: step = step_absorb(DomG, 3'd2);
      6'd11: step = step_squeeze(SlotEncapsKey);

      // r2, e and r1 from the theta stream
      6'd12: step = step_sample_r();

      // v = Encode(m) + s*r2 + e, written before the accumulator takes u
      6'd13: step = step_product_r(CoefOmegaR);
      6'd14: step = step_encode();
      6'd15: step = step_write_acc(FieldV);

      // u = r1 + h*r2
      6'd16: step = step_sample_h();
      6'd17: step = step_product_r(CoefOmegaR2);
      6'd18: step = step_write_acc(FieldU);
      6'd19: step = step_write_scratch(BufCt, FieldSalt, PassRecomb);

      // K shares
      6'd20:   step = step_deliver(2'd0);
      6'd21:   step = step_deliver(2'd1);
      6'd22:   step = step_deliver(2'd2);
      default: step = step_idle();
    endcase
    return step;
  endfunction

  function automatic dpk_step_t decaps_step(input logic [PcW-1:0] pc);
    dpk_step_t step;
    step = step_idle();
    unique case (pc)
      // the ciphertext once, word for word
      6'd0: begin
        step.en = EnDma | EnRoute;
        step.start = EnDma | EnRoute;
        step.wait_done = EnDma | EnRoute;
        step.dma_buf = BufCt;
        step.field = FieldCt;
      end

      // seed_dk and sigma, share 0 then share 1
      6'd1: step = step_read_dk(1'b0, FieldSeedDk, SlotSeedDk);
      6'd2: step = step_read_dk(1'b0, FieldSigma, SlotSigma);
      6'd3: step = step_read_dk(1'b1, FieldSeedDk, SlotSeedDk);
      6'd4: step = step_read_dk(1'b1, FieldSigma, SlotSigma);

      // y alone from the seed_dk stream
      6'd5: begin
        step.en = EnPrng | EnKeccak | EnConv | EnSamp | EnRoute;
        step.start = EnKeccak | EnSamp | EnRoute;
        step.wait_done = EnSamp;
        step.keccak_absorb_len = LenSeed;
        step.keccak_dom = DomXof;
        step.keccak_squeeze_len = LenNone;
        step.samp_mode = SampFixedWeightRej;
        step.samp_vectors = 2'd1;
        step.samp_base = CoefZero;
        step.absorb_src = SrcScratch;
        step.field = FieldSeedDk;
      end

      // u into the dense rams, then u*y without insertion
      6'd6: begin
        step.en = EnRoute;
        step.start = EnRoute;
        step.wait_done = EnRoute;
        step.field = FieldU;
        step.dense_from_ct = 1'b1;
      end
      6'd7: begin
        step.en = EnPrng | EnConv | EnMul | EnRoute;
        step.start = EnMul;
        step.wait_done = EnMul;
        step.mul_sparse1 = CoefZero;
      end

      // m' = Decode(v + Truncate(u*y, l))
      6'd8: begin
        step.en = EnRoute;
        step.start = EnRoute;
        step.wait_done = EnRoute;
        step.field = FieldV;
        step.acc_xor = 1'b1;
      end
      6'd9: begin
        step.en = EnPrng | EnRm | EnRs | EnRoute;
        step.start = EnRm | EnRs | EnRoute;
        step.wait_done = EnRm | EnRs | EnRoute;
        step.rm_mode = RmDecode;
        step.rs_mode = RsDecode;
        step.scratch_src = SrcRs;
        step.scratch_wr_base = SlotMsg;
      end

      // ek once, as in encapsulation
      6'd10: step = step_read_ek(3'd0);
      6'd11: step = step_read_ek(3'd1);
      6'd12: step = step_squeeze(SlotHashEk);

      // K_bar = J(H(ek) || sigma || u || v || salt) into dpk_cmp
      6'd13: step = step_absorb(DomJ, 3'd0);
      6'd14: step = step_absorb(DomJ, 3'd1);
      6'd15: step = step_absorb(DomJ, 3'd2);
      6'd16: step = step_absorb(DomJ, 3'd3);
      6'd17: step = step_absorb(DomJ, 3'd4);
      6'd18: step = step_squeeze_key(CmpKeyBar);

      // K' into dpk_cmp and theta' into the scratch
      6'd19: step = step_absorb(DomG, 3'd0);
      6'd20: step = step_absorb(DomG, 3'd1);
      6'd21: step = step_absorb(DomG, 3'd2);
      6'd22: step = step_squeeze_key(CmpKeyPrime);
      6'd23: step = step_sample_r();

      // v' compared with v by both passes, then the accumulator is free for u'
      6'd24: step = step_product_r(CoefOmegaR);
      6'd25: step = step_encode();
      6'd26: step = step_cmp(CmpInit, CmpPassA);
      6'd27: step = step_cmp(CmpInit, CmpPassB);
      6'd28: step = step_compare(FieldV, CmpPassA);
      6'd29: step = step_compare(FieldV, CmpPassB);

      // u' compared with u by both passes
      6'd30: step = step_sample_h();
      6'd31: step = step_product_r(CoefOmegaR2);
      6'd32: step = step_compare(FieldU, CmpPassA);
      6'd33: step = step_compare(FieldU, CmpPassB);

      // K selected, every ram and the scratch zeroized, then K delivered and its holders cleared
      6'd34:   step = step_cmp(CmpSelect, CmpPassA);
      6'd35:   step = step_zeroize();
      6'd36:   step = step_deliver_selected(2'd0);
      6'd37:   step = step_deliver_selected(2'd1);
      6'd38:   step = step_deliver_selected(2'd2);
      6'd39:   step = step_clear_key();
      default: step = step_idle();
    endcase
    return step;
  endfunction

  function automatic dpk_step_t program_step(input dpk_opcode_e opcode, input logic [PcW-1:0] pc,
                                             input logic ks_std);
    dpk_step_t step;
    unique case (opcode)
      OpKeygen: step = keygen_step(pc, ks_std);
      OpEncaps: step = encaps_step(pc);
      OpDecaps: step = decaps_step(pc);
      default:  step = step_idle();
    endcase
    return step;
  endfunction

  function automatic logic runs(input dpk_job_cond_e cond, input logic supplied,
                                input logic ks_std);
    logic taken;
    unique case (cond)
      CondDrawn: taken = !supplied;
      CondDrawnSigma: taken = !supplied && !ks_std;
      CondSupplied: taken = supplied;
      CondSuppliedSigma: taken = supplied && !ks_std;
      CondKsStd: taken = ks_std;
      default: taken = 1'b1;
    endcase
    return taken;
  endfunction

  // the first step at or after scan_i that the job runs; the programs keep every run of passed
  // steps within MaxSkip
  always_comb begin
    logic found;
    logic [PcW-1:0] candidate;
    found  = 1'b0;
    scan_o = scan_i;
    for (int unsigned skip = 0; skip <= MaxSkip; skip++) begin
      candidate = scan_i + PcW'(skip);
      if (!found && runs(
              program_step(opcode_i, candidate, ks_std_i).job_cond, supplied_i, ks_std_i
          )) begin
        found  = 1'b1;
        scan_o = candidate;
      end
    end
  end

  assign valid_o = (opcode_i == OpKeygen) || (opcode_i == OpEncaps) || (opcode_i == OpDecaps);
  assign step_o  = program_step(opcode_i, pc_i, ks_std_i);

endmodule
