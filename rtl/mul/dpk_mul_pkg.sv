package dpk_mul_pkg;

  import dpk_pkg::*;

  // randomness field split
  localparam int unsigned RandMaskLsb = 0;
  localparam int unsigned RandAuxLsb = RandMulMaskW;
  localparam int unsigned CandW = NW;

  // mask shift register, one tap every second word
  localparam int unsigned MaskWords = 2 * MaxLanes - 1;

  // sweep steps, m + SweepTail of them per chunk
  localparam int unsigned StepW = WordCountW;
  localparam int unsigned SweepTail = 8;
  localparam int unsigned OffsetW = 8;
  localparam int unsigned BitW = 6;

  // read branch pipeline, in steps after the read issue
  localparam int unsigned ReadInsStep = 3;

  // write stage pipeline, in steps
  localparam int unsigned WriteInStep = 5;
  localparam int unsigned WriteOutStep = 7;

  // conversion slots per chunk, two per lane
  localparam int unsigned SlotCount = 2 * MaxLanes;
  localparam int unsigned SlotW = $clog2(SlotCount);
  localparam int unsigned SlotCountW = SlotW + 1;

  // window word tag
  typedef struct packed {
    logic partial;
    logic wrapped;
  } dpk_mul_tag_t;

  // one support pair of a chunk, as converted
  typedef struct packed {
    logic          dummy;
    logic          insert;
    logic [NW-1:0] rot;
    logic [NW-1:0] pos;
  } dpk_mul_entry_t;

  // conversion destination
  typedef struct packed {
    logic [LaneW-1:0] lane;
    logic             second;
  } dpk_mul_slot_t;

endpackage
