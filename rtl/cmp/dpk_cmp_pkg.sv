package dpk_cmp_pkg;

  import dpk_pkg::*;

  // zero test tree over one word
  localparam int unsigned TreeLevels = 6;
  localparam int unsigned TreeGadgets = WordW - 1;
  localparam int unsigned KeyWords = KeyW / WordW;
  localparam int unsigned KeyIdxW = 2;

  // words taken before the last one reaches the accumulator
  localparam int unsigned DrainCycles = TreeLevels + 1;
  localparam int unsigned DrainW = 3;

  // randomness field, one draw per masked cycle, every slice its own
  localparam int unsigned RandTreeLsb = 0;
  localparam int unsigned RandTreeW = 2 * TreeGadgets;
  localparam int unsigned RandAccLsb = RandTreeLsb + RandTreeW;
  localparam int unsigned RandAccW = 2;
  localparam int unsigned RandSelLsb = RandAccLsb + RandAccW;
  localparam int unsigned RandSelW = 2 * WordW;
  localparam int unsigned RandUsedW = RandSelLsb + RandSelW;

  typedef enum logic [3:0] {
    StIdle,
    StInit,
    StWords,
    StDrain,
    StSelKeep,
    StSelTake,
    StSelMul,
    StSelXor,
    StSelOut,
    StKeyIn,
    StKeyOut0,
    StKeyGap,
    StKeyOut1,
    StDone
  } dpk_cmp_state_e;

endpackage
