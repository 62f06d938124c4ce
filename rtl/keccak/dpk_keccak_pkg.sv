package dpk_keccak_pkg;

  import dpk_pkg::*;

  // state geometry
  localparam int unsigned KeccakLaneW = WordW;
  localparam int unsigned Lanes = 25;
  localparam int unsigned StateW = KeccakStateW;
  localparam int unsigned RateLanes = ShakeRateLanes;
  localparam int unsigned RateW = RateLanes * KeccakLaneW;
  localparam int unsigned LaneIdxW = 5;
  localparam int unsigned ByteIdxW = 3;
  localparam int unsigned RateBytes = ShakeRateBytes;
  localparam int unsigned AlignW = 2 * KeccakLaneW - 8;

  // round schedule, one linear cycle and four chi cycles per round
  localparam int unsigned Rounds = 24;
  localparam int unsigned RoundW = 5;
  localparam int unsigned ChiSlices = 16;
  localparam int unsigned ChiGroups = KeccakLaneW / ChiSlices;
  localparam int unsigned GroupW = 2;
  localparam int unsigned ChiW = ChiSlices * Lanes;
  localparam int unsigned PhaseW = 3;
  localparam logic [PhaseW-1:0] PhaseLinear = 3'd0;
  localparam logic [PhaseW-1:0] PhaseLastChi = 3'd4;

  // sponge counters
  localparam int unsigned SpongeWordW = ByteLenW - 2;

  typedef logic [StateW-1:0] dpk_keccak_state_t;
  typedef logic [ChiW-1:0] dpk_keccak_chi_t;

  typedef enum logic [2:0] {
    ShareHold,
    ShareClear,
    ShareXor,
    ShareLinear,
    ShareChi
  } dpk_keccak_share_op_e;

  typedef enum logic [2:0] {
    SpongeIdle,
    SpongeAbsorb,
    SpongePad,
    SpongePerm,
    SpongeSqueeze,
    SpongeDrain
  } dpk_keccak_sponge_e;

  function automatic logic [KeccakLaneW-1:0] round_constant(input logic [RoundW-1:0] round);
    logic [KeccakLaneW-1:0] constant;
    unique case (round)
      5'd0: constant = 64'h0000_0000_0000_0001;
      5'd1: constant = 64'h0000_0000_0000_8082;
      5'd2: constant = 64'h8000_0000_0000_808A;
      5'd3: constant = 64'h8000_0000_8000_8000;
      5'd4: constant = 64'h0000_0000_0000_808B;
      5'd5: constant = 64'h0000_0000_8000_0001;
      5'd6: constant = 64'h8000_0000_8000_8081;
      5'd7: constant = 64'h8000_0000_0000_8009;
      5'd8: constant = 64'h0000_0000_0000_008A;
      5'd9: constant = 64'h0000_0000_0000_0088;
      5'd10: constant = 64'h0000_0000_8000_8009;
      5'd11: constant = 64'h0000_0000_8000_000A;
      5'd12: constant = 64'h0000_0000_8000_808B;
      5'd13: constant = 64'h8000_0000_0000_008B;
      5'd14: constant = 64'h8000_0000_0000_8089;
      5'd15: constant = 64'h8000_0000_0000_8003;
      5'd16: constant = 64'h8000_0000_0000_8002;
      5'd17: constant = 64'h8000_0000_0000_0080;
      5'd18: constant = 64'h0000_0000_0000_800A;
      5'd19: constant = 64'h8000_0000_8000_000A;
      5'd20: constant = 64'h8000_0000_8000_8081;
      5'd21: constant = 64'h8000_0000_0000_8080;
      5'd22: constant = 64'h0000_0000_8000_0001;
      5'd23: constant = 64'h8000_0000_8000_8008;
      default: constant = '0;
    endcase
    return constant;
  endfunction

  // rotation of lane x + 5y
  function automatic int unsigned rho_offset(input logic [LaneIdxW-1:0] lane);
    int unsigned offset;
    unique case (lane)
      5'd0: offset = 0;
      5'd1: offset = 1;
      5'd2: offset = 62;
      5'd3: offset = 28;
      5'd4: offset = 27;
      5'd5: offset = 36;
      5'd6: offset = 44;
      5'd7: offset = 6;
      5'd8: offset = 55;
      5'd9: offset = 20;
      5'd10: offset = 3;
      5'd11: offset = 10;
      5'd12: offset = 43;
      5'd13: offset = 25;
      5'd14: offset = 39;
      5'd15: offset = 41;
      5'd16: offset = 45;
      5'd17: offset = 15;
      5'd18: offset = 21;
      5'd19: offset = 8;
      5'd20: offset = 18;
      5'd21: offset = 2;
      5'd22: offset = 61;
      5'd23: offset = 56;
      5'd24: offset = 14;
      default: offset = 0;
    endcase
    return offset;
  endfunction

  function automatic logic [KeccakLaneW-1:0] rotate_left(input logic [KeccakLaneW-1:0] lane,
                                                         input int unsigned amount);
    return (lane << amount) | (lane >> ((KeccakLaneW - amount) % KeccakLaneW));
  endfunction

  // lane select over the rate only, the lanes a stream reaches
  function automatic logic [KeccakLaneW-1:0] rate_lane(input dpk_keccak_state_t state,
                                                       input logic [LaneIdxW-1:0] lane);
    logic [KeccakLaneW-1:0] word;
    word = '0;
    for (int i = 0; i < RateLanes; i++) begin
      if (lane == LaneIdxW'(i)) begin
        word = state[i*KeccakLaneW+:KeccakLaneW];
      end
    end
    return word;
  endfunction

  function automatic logic [SpongeWordW-1:0] words_of_bytes(input logic [ByteLenW-1:0] bytes);
    return SpongeWordW'(({1'b0, bytes} + (ByteLenW + 1)'(StrbW - 1)) >> ByteIdxW);
  endfunction

  // strobe of a final word holding 1 to 7 bytes
  function automatic logic [StrbW-1:0] tail_strb(input logic [ByteIdxW-1:0] bytes);
    return StrbW'((9'd1 << bytes) - 9'd1);
  endfunction

  function automatic logic [ByteIdxW:0] strb_count(input logic [StrbW-1:0] strb);
    logic [ByteIdxW:0] count;
    count = '0;
    for (int i = 0; i < StrbW; i++) begin
      count = count + (ByteIdxW + 1)'(strb[i]);
    end
    return count;
  endfunction

  function automatic logic [KeccakLaneW-1:0] strb_mask(input logic [StrbW-1:0] strb);
    logic [KeccakLaneW-1:0] mask;
    for (int i = 0; i < StrbW; i++) begin
      mask[8*i+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

  // theta, rho and pi of one share
  function automatic dpk_keccak_state_t theta_rho_pi(input dpk_keccak_state_t state);
    logic [4:0][KeccakLaneW-1:0] parity;
    logic [4:0][KeccakLaneW-1:0] effect;
    logic [KeccakLaneW-1:0] mixed;
    dpk_keccak_state_t result;

    for (int x = 0; x < 5; x++) begin
      parity[x] = '0;
      for (int y = 0; y < 5; y++) begin
        parity[x] ^= state[(x+5*y)*KeccakLaneW+:KeccakLaneW];
      end
    end

    for (int x = 0; x < 5; x++) begin
      effect[x] = parity[(x+4)%5] ^ rotate_left(parity[(x+1)%5], 1);
    end

    result = '0;
    for (int x = 0; x < 5; x++) begin
      for (int y = 0; y < 5; y++) begin
        mixed = state[(x+5*y)*KeccakLaneW+:KeccakLaneW] ^ effect[x];
        result[(y+5*((2*x+3*y)%5))*KeccakLaneW+:KeccakLaneW] =
            rotate_left(mixed, rho_offset(LaneIdxW'(x + 5 * y)));
      end
    end
    return result;
  endfunction

endpackage
