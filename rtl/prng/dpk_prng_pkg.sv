package dpk_prng_pkg;

  import dpk_pkg::*;

  // keccak-p[400] geometry
  localparam int unsigned KeccakLaneW = 16;
  localparam int unsigned KeccakLanes = 25;
  localparam int unsigned RateLanes = PrngRateW / KeccakLaneW;
  localparam int unsigned RoundsPerStep = 4;
  localparam int unsigned RoundsPerPerm = 20;
  localparam int unsigned Phases = RoundsPerPerm / RoundsPerStep;
  localparam int unsigned PhaseW = 3;
  localparam int unsigned TagLane = KeccakLanes - 1;

  // seeding
  localparam int unsigned WordsPerInstance = PrngRateW / WordW;
  localparam int unsigned SeedCountW = $clog2(PrngSeedWords);
  localparam int unsigned WordSelW = $clog2(WordsPerInstance);
  localparam int unsigned LanesPerWord = WordW / KeccakLaneW;

  // entropy draw
  localparam int unsigned DrawMaxWords = 4;
  localparam int unsigned DrawIndexW = 3;
  localparam int unsigned DrawFillW = 4;

  // The decoder takes a step in three windows: two that split the keccak field together with the
  // mul field and the spare bits above it, and then the low part of the sampling field, so that
  // the sampling field stays whole until the step ends.
  localparam int unsigned RmWindows = 3;
  localparam int unsigned RmWinW = 2;
  localparam int unsigned RandRmW = (RandKeccakW + PrngStepW - RandMulLsb) / 2;
  localparam int unsigned RandRmHighW = PrngStepW - RandMulLsb;

  // health and step counters
  localparam int unsigned RunCountW = 8;
  localparam int unsigned StepCountW = PrngCountW;

  typedef logic [KeccakLaneW-1:0] lane_t;
  typedef lane_t [KeccakLanes-1:0] state_t;

  typedef enum logic [1:0] {
    PrngIdle = 2'd0,
    PrngSeed = 2'd1,
    PrngWarm = 2'd2,
    PrngRun  = 2'd3
  } prng_mode_e;

  typedef enum logic [1:0] {
    DrawIdle = 2'd0,
    DrawFill = 2'd1,
    DrawEmit = 2'd2
  } draw_mode_e;

  // every flop enable of the unit, gathered so the idle rule can be observed
  typedef struct packed {
    logic core;
    logic mode;
    logic phase;
    logic seed_count;
    logic step_count;
    logic due;
    logic pending;
    logic rm_win;
    logic capture;
    logic health;
    logic err;
    logic draw;
  } prng_flop_en_t;

  // rotation offsets by lane index x + 5y
  localparam int unsigned RhoOffset[KeccakLanes] = '{
      0,
      1,
      62,
      28,
      27,
      36,
      44,
      6,
      55,
      20,
      3,
      10,
      43,
      25,
      39,
      41,
      45,
      15,
      21,
      8,
      18,
      2,
      61,
      56,
      14
  };

  // round constants truncated to the lane width
  localparam lane_t RoundConst[RoundsPerPerm] = '{
      16'h0001,
      16'h8082,
      16'h808A,
      16'h8000,
      16'h808B,
      16'h0001,
      16'h8081,
      16'h8009,
      16'h008A,
      16'h0088,
      16'h8009,
      16'h000A,
      16'h808B,
      16'h008B,
      16'h8089,
      16'h8003,
      16'h8002,
      16'h0080,
      16'h800A,
      16'h000A
  };

  // capacity lane value that keeps the six instances apart
  function automatic lane_t instance_tag(input int unsigned index);
    return lane_t'(32'h5A00 + index);
  endfunction

  function automatic lane_t rotl(input lane_t value, input int unsigned amount);
    int unsigned shift;
    shift = amount % KeccakLaneW;
    return lane_t'((value << shift) | (value >> ((KeccakLaneW - shift) % KeccakLaneW)));
  endfunction

endpackage
