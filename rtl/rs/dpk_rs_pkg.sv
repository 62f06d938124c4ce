package dpk_rs_pkg;

  import dpk_pkg::*;
  import dpk_gf_pkg::*;

  // sizes
  localparam int unsigned SynMax = 2 * DeltaMax;
  localparam int unsigned LamLen = DeltaMax + 1;
  localparam int unsigned SymIdxW = 7;
  localparam int unsigned CoefIdxW = 6;
  localparam int unsigned StepW = 5;

  // lanes
  localparam int unsigned MulLanes = 4;
  localparam int unsigned PubLanes = 12;
  localparam int unsigned ChienLanes = 4;
  localparam int unsigned ChienPolys = 3;
  localparam int unsigned StepCopies = 4;

  // randomness field, one draw per masked cycle
  localparam int unsigned MulRandW = 2 * GfW * GfW;
  localparam int unsigned SelRandW = 2 * GfW;
  localparam int unsigned ZeroRandW = 14;
  localparam int unsigned IncRandW = 12;
  localparam int unsigned CondRandW = 2;
  localparam int unsigned RandMulsLsb = 0;
  localparam int unsigned RandSelLsb = RandMulsLsb + MulLanes * MulRandW;
  localparam int unsigned RandZeroLsb = RandSelLsb + MulLanes * SelRandW;
  localparam int unsigned RandAuxLsb = RandZeroLsb + ZeroRandW;
  localparam int unsigned RandUsedW = RandAuxLsb + (ChienLanes - 1) * ZeroRandW;

  // latencies in drawn cycles
  localparam int unsigned MulLatency = 2;
  localparam int unsigned ZeroCycles = 4;
  localparam int unsigned ForneySteps = 16;

  typedef enum logic [4:0] {
    StIdle,
    StRecv,
    StSynSet,
    StSynRun,
    StBmDsc,
    StBmZero,
    StBmUpd,
    StOmega,
    StChSet,
    StChRun,
    StForney,
    StOut,
    StEncIn,
    StLfsrFeed,
    StLfsrRun,
    StEncOut,
    StDone
  } dpk_rs_state_e;

  // where a lane product goes once it leaves the multipliers
  typedef enum logic [1:0] {
    TagNone,
    TagDsc,
    TagOmega,
    TagUpd
  } dpk_rs_tag_e;

  typedef struct packed {
    dpk_rs_tag_e         kind;
    logic [CoefIdxW-1:0] idx;
  } dpk_rs_tag_t;

endpackage
