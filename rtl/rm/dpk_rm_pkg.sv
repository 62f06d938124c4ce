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

  // randomness field, one draw per advancing cycle
  localparam int unsigned LaneRandW = 2 * ArithW;
  localparam int unsigned B2ARandW = Lanes * LaneRandW;
  localparam int unsigned A2BRandW = 2 * ArithW;
  localparam int unsigned AbsRandW = MagW;
  localparam int unsigned CmpAddRandW = 2 * MagW;

  function automatic int unsigned cmp_rand_width(input int unsigned level);
    return CmpAddRandW + live_width(level);
  endfunction

  localparam int unsigned RandB2ALsb = 0;
  localparam int unsigned RandA2BLsb = RandB2ALsb + B2ARandW;
  localparam int unsigned RandAbsLsb = RandA2BLsb + A2BRandW;
  localparam int unsigned RandCmpLsb = RandAbsLsb + AbsRandW;

  function automatic int unsigned cmp_rand_lsb(input int unsigned level);
    int unsigned lsb;
    lsb = RandCmpLsb;
    for (int unsigned t = 0; t < level; t++) lsb += cmp_rand_width(t);
    return lsb;
  endfunction

  localparam int unsigned RandUsedW = cmp_rand_lsb(IdxW);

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
