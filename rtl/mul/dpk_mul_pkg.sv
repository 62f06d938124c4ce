package dpk_mul_pkg;

  import dpk_pkg::*;

  // randomness field split
  localparam int unsigned RandMaskLsb = 0;
  localparam int unsigned RandAuxLsb = RandMulMaskW;
  localparam int unsigned CandW = NW;

  // mask shift register, one tap every second word
  localparam int unsigned MaskWords = 2 * MaxLanes - 1;

  // sweep positions and token counts
  localparam int unsigned StepW = WordCountW;
  localparam int unsigned PosW = DenseAddrW;
  localparam int unsigned OffsetW = 8;
  localparam int unsigned BitW = 6;

  // a segment issues its reads, two head words for its read window, two head words for its
  // write window, and the last token of a sweep is followed by the pipeline depth
  localparam int unsigned HeadTokens = 4;
  localparam int unsigned SweepDrain = 5;

  // hiding, with m of at least 16 so that both segments are non-empty
  localparam int unsigned HidingMinM = 16;
  localparam int unsigned JitterW = 3;
  localparam int unsigned SelBufW = 8 * RandMulAuxW;
  localparam int unsigned SelCountW = $clog2(SelBufW + 1);

  // conversion slots per chunk, two per lane
  localparam int unsigned SlotCount = 2 * MaxLanes;
  localparam int unsigned SlotW = $clog2(SlotCount);
  localparam int unsigned SlotCountW = SlotW + 1;

  typedef enum logic {
    SegA = 1'b0,
    SegB = 1'b1
  } dpk_mul_seg_e;

  typedef enum logic [1:0] {
    TokVoid  = 2'd0,
    TokRead  = 2'd1,
    TokRHead = 2'd2,
    TokWHead = 2'd3
  } dpk_mul_tok_e;

  // one sweep token as it moves through the pipeline
  typedef struct packed {
    dpk_mul_tok_e    kind;
    dpk_mul_seg_e    seg;
    logic            head;
    logic            extract;
    logic            write;
    logic [PosW-1:0] rpos;
    logic [PosW-1:0] bpos;
  } dpk_mul_tok_t;

  // read window tag
  typedef struct packed {
    logic partial;
    logic wrapped;
  } dpk_mul_tag_t;

  // per-advance controls of the read branches, by pipeline stage
  typedef struct packed {
    logic            advance;
    logic            read;
    dpk_mul_seg_e    read_seg;
    logic            read_pos_last;
    logic            shift;
    dpk_mul_seg_e    shift_seg;
    logic            shift_head;
    logic            shift_index;
    logic [1:0][1:0] capture;
    logic            insert;
    logic [PosW-1:0] insert_pos;
    dpk_mul_seg_e    extract_seg;
  } dpk_mul_rd_ctl_t;

  // per-advance controls of the write stages, by pipeline stage
  typedef struct packed {
    logic            advance;
    logic            shift;
    dpk_mul_seg_e    shift_seg;
    logic            shift_head;
    logic            shift_index;
    logic            shift_partial;
    logic [1:0][1:0] capture;
    logic            extract;
    dpk_mul_seg_e    extract_seg;
    logic            extract_last;
    logic            write;
  } dpk_mul_wr_ctl_t;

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
