package dpk_rm_pkg;

  import dpk_pkg::*;

  // codeword and transform sizes
  localparam int unsigned CodeBits = 128;
  localparam int unsigned CodeWords = CodeBits / WordW;
  localparam int unsigned IdxW = 7;
  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneGroups = CodeBits / Lanes;
  localparam int unsigned BytesPerWord = WordW / Lanes;
  localparam int unsigned Layers = IdxW;

  // arithmetic shares are taken modulo 2^15, since |T[x]| <= 64 * rm_dup <= 16320 for any 8-bit
  // duplication count, and the magnitudes fit 14 bits
  localparam int unsigned ArithW = 15;
  localparam int unsigned MagW = 14;
  localparam int unsigned SignBit = MagW;
  localparam int unsigned RecW = MagW + 1 + IdxW;

  // tournament records hold the magnitude, the sign and the index bits decided so far
  function automatic int unsigned live_width(input int unsigned level);
    return MagW + 1 + level;
  endfunction

  // latencies in advancing cycles
  localparam int unsigned B2ALatency = 4;
  localparam int unsigned A2BLatency = ArithW + 2;
  localparam int unsigned AbsLatency = MagW + 2;
  localparam int unsigned CmpLatency = MagW + 4;

  // randomness. Every gadget takes fresh bits in the cycles it works on data and none in the
  // others: a conversion lane in the cycle it takes a codeword bit, position i of a skewed adder i
  // cycles after its operands entered, and the select of a compare level MagW + 1 cycles after its
  // pair entered. The gadget inputs, in this order, hold 2 * ArithW bits per conversion lane, the
  // A2B adder's propagate and generate bits, the incrementer's propagate bits of abs, and per
  // compare level the subtractor's propagate and generate bits and the select's bits.
  localparam int unsigned LaneRandW = 2 * ArithW;
  localparam int unsigned B2ARandW = Lanes * LaneRandW;
  localparam int unsigned A2BRandW = 2 * ArithW;
  localparam int unsigned AbsRandW = MagW;
  localparam int unsigned CmpAddRandW = 2 * MagW;

  function automatic int unsigned cmp_rand_width(input int unsigned level);
    return CmpAddRandW + live_width(level);
  endfunction

  localparam int unsigned GadB2ALsb = 0;
  localparam int unsigned GadA2BLsb = GadB2ALsb + B2ARandW;
  localparam int unsigned GadAbsLsb = GadA2BLsb + A2BRandW;
  localparam int unsigned GadCmpLsb = GadAbsLsb + AbsRandW;

  function automatic int unsigned cmp_gadget_lsb(input int unsigned level);
    int unsigned lsb;
    lsb = GadCmpLsb;
    for (int unsigned t = 0; t < level; t++) lsb += cmp_rand_width(t);
    return lsb;
  endfunction

  localparam int unsigned GadRandW = cmp_gadget_lsb(IdxW);

  // The decoder's draw, one window of a PRNG step on each advancing cycle in which a gadget works
  // on data. Pairs of compare level t come at least 2^(t+1) advancing cycles apart, so of each
  // block of 2^(t+1) subtractor positions at most one holds a pair, and a block takes one
  // propagate and one generate bit of the draw. Every other gadget bit has a draw bit of its own.
  function automatic int unsigned cmp_blocks(input int unsigned level);
    return (MagW + (2 ** (level + 1)) - 1) / (2 ** (level + 1));
  endfunction

  function automatic int unsigned cmp_draw_width(input int unsigned level);
    return 2 * cmp_blocks(level) + live_width(level);
  endfunction

  localparam int unsigned RandB2ALsb = 0;
  localparam int unsigned RandA2BLsb = RandB2ALsb + B2ARandW;
  localparam int unsigned RandAbsLsb = RandA2BLsb + A2BRandW;
  localparam int unsigned RandCmpLsb = RandAbsLsb + AbsRandW;

  function automatic int unsigned cmp_rand_lsb(input int unsigned level);
    int unsigned lsb;
    lsb = RandCmpLsb;
    for (int unsigned t = 0; t < level; t++) lsb += cmp_draw_width(t);
    return lsb;
  endfunction

  localparam int unsigned RandUsedW = cmp_rand_lsb(IdxW);

  // compare level of a gadget bit at or above GadCmpLsb
  function automatic int unsigned cmp_level(input int unsigned j);
    int unsigned level;
    level = 0;
    while (level + 1 < IdxW && j >= cmp_gadget_lsb(level + 1)) level++;
    return level;
  endfunction

  // the draw bit that feeds gadget bit j
  function automatic int unsigned draw_source(input int unsigned j);
    int unsigned level, k, blocks;
    if (j < GadCmpLsb) return j;
    level = cmp_level(j);
    k = j - cmp_gadget_lsb(level);
    blocks = cmp_blocks(level);
    if (k < MagW) return cmp_rand_lsb(level) + (k >> (level + 1));
    if (k < CmpAddRandW) return cmp_rand_lsb(level) + blocks + ((k - MagW) >> (level + 1));
    return cmp_rand_lsb(level) + 2 * blocks + (k - CmpAddRandW);
  endfunction

  // codeword halves of the encoder
  function automatic logic [WordW-1:0] encode_half(input logic [7:0] sym, input logic half);
    logic [WordW-1:0] bits;
    logic [ IdxW-1:0] j;
    for (int unsigned k = 0; k < WordW; k++) begin
      j = {half, 6'(k)};
      bits[k] = sym[7] ^ (^(sym[IdxW-1:0] & j));
    end
    return bits;
  endfunction

  // decoder phases of the transform bank
  typedef enum logic [1:0] {
    FhtIdle,
    FhtLayer,
    FhtDrain
  } dpk_rm_fht_state_e;

endpackage
