module dpk_seq_rom
  import dpk_pkg::*;
  import dpk_seq_pkg::*;
(
    input  dpk_opcode_e           opcode_i,
    input  logic        [PcW-1:0] pc_i,
    output logic                  valid_o,
    output dpk_step_t             step_o
);

  localparam dpk_unit_vec_t EnPrng = dpk_unit_vec_t'(1) << UnitPrng;
  localparam dpk_unit_vec_t EnKeccak = dpk_unit_vec_t'(1) << UnitKeccak;
  localparam dpk_unit_vec_t EnConv = dpk_unit_vec_t'(1) << UnitConv;
  localparam dpk_unit_vec_t EnSamp = dpk_unit_vec_t'(1) << UnitSamp;
  localparam dpk_unit_vec_t EnMul = dpk_unit_vec_t'(1) << UnitMul;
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
    return step;
  endfunction

  // entropy into the scratch
  function automatic dpk_step_t step_draw(input logic [ScratchAddrW-1:0] slot);
    dpk_step_t step;
    step = step_idle();
    step.en = EnPrng | EnRoute;
    step.start = EnPrng | EnRoute;
    step.wait_done = EnRoute;
    step.draw_len = LenSeed;
    step.draw_secret = 1'b1;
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

  function automatic dpk_step_t keygen_step(input logic [PcW-1:0] pc);
    dpk_step_t step;
    step = step_idle();
    unique case (pc)
      // seed_KEM and sigma
      6'd0: step = step_draw(SlotSeedKem);
      6'd1: step = step_draw(SlotSigma);

      // seed_dk and seed_ek from seed_KEM
      6'd2: begin
        step.en = EnPrng | EnKeccak | EnRoute;
        step.start = EnKeccak | EnRoute;
        step.wait_done = EnKeccak | EnRoute;
        step.keccak_absorb_len = LenSeed;
        step.keccak_dom = DomI;
        step.keccak_squeeze_len = LenSeed2;
        step.absorb_src = SrcScratch;
        step.field = FieldSeedKem;
        step.scratch_src = SrcKeccak;
        step.scratch_wr_base = SlotSeedDk;
      end

      // y then x from the seed_dk stream
      6'd3: begin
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
      6'd4: begin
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
      end

      // s = x + h*y
      6'd5: begin
        step.en = EnPrng | EnConv | EnMul | EnRoute;
        step.start = EnMul;
        step.wait_done = EnMul;
        step.mul_sparse1 = CoefZero;
        step.mul_sparse2 = CoefOmega;
        step.mul_insert = 1'b1;
      end

      // ek fields
      6'd6: step = step_write_scratch(BufEk, FieldSeedEk, PassRecomb);
      6'd7: begin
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
      6'd8: step = step_write_scratch(BufDk0, FieldSeedDk, PassShare0);
      6'd9: step = step_write_scratch(BufDk0, FieldSigma, PassShare0);
      6'd10: step = step_write_scratch(BufDk0, FieldSeedKem, PassShare0);
      6'd11: step = step_write_scratch(BufDk1, FieldSeedDk, PassShare1);
      6'd12: step = step_write_scratch(BufDk1, FieldSigma, PassShare1);
      6'd13: begin
        step = step_write_scratch(BufDk1, FieldSeedKem, PassShare1);
        step.last = 1'b1;
      end
      default: step = step_idle();
    endcase
    return step;
  endfunction

  // programs
  always_comb begin
    valid_o = 1'b0;
    step_o  = step_idle();
    unique case (opcode_i)
      OpKeygen: begin
        valid_o = 1'b1;
        step_o  = keygen_step(pc_i);
      end
      default: ;
    endcase
  end

endmodule
