package dpk_cmp_pkg;

  import dpk_pkg::*;

  // zero test tree over one word
  localparam int unsigned TreeLevels = 6;
  localparam int unsigned TreeGadgets = WordW - 1;
  localparam int unsigned KeyWords = KeyW / WordW;

  // words taken before the last one reaches the accumulator
  localparam int unsigned DrainCycles = TreeLevels + 1;

  // the select draws once per key word and once more for the second gadget of the last word
  localparam int unsigned SelDraws = KeyWords + 1;
  localparam int unsigned PhaseW = 3;

  // pass counts saturate, so a stream of any length never wraps back to the expected count
  localparam int unsigned PassWordsW = WordCountW + 1;
  localparam int unsigned PassBytesW = NW;
  localparam int unsigned LoadsW = 2;
  // word loads of the output register, saturating above the one complete select
  localparam int unsigned OutLoadsW = $clog2(KeyWords + 1) + 1;

  // randomness of a pass draw; both passes read the same bits, and one pass takes each draw
  localparam int unsigned RandTreeLsb = 0;
  localparam int unsigned RandTreeW = 2 * TreeGadgets;
  localparam int unsigned RandAccLsb = RandTreeLsb + RandTreeW;
  localparam int unsigned RandAccW = 2;
  localparam int unsigned RandPassW = RandAccLsb + RandAccW;

  // randomness of a select draw: draw d feeds the difference gadget of key word d and the two
  // gadgets of word d - 1, and bits RandKeyLsb up carry word d - 1 of R
  localparam int unsigned RandDiffLsb = 0;
  localparam int unsigned RandDiffW = 2 * WordW;
  localparam int unsigned RandBothLsb = RandDiffLsb + RandDiffW;
  localparam int unsigned RandBothW = 2 * WordW;
  localparam int unsigned RandMaskLsb = RandBothLsb + RandBothW;
  localparam int unsigned RandMaskW = 2 * WordW;
  localparam int unsigned RandKeyLsb = RandMaskLsb + RandMaskW;
  localparam int unsigned RandKeyW = WordW;
  localparam int unsigned RandSelW = RandKeyLsb + RandKeyW;

  typedef enum logic [3:0] {
    StIdle,
    StInit,
    StWords,
    StDrain,
    StBarIn,
    StPrimeIn,
    StSelect,
    StSelEnd,
    StWrite,
    StKeyIn,
    StKeyOut0,
    StKeyGap,
    StKeyOut1,
    StDone
  } dpk_cmp_state_e;

endpackage
