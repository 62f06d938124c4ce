package dpk_dma_pkg;

  import dpk_pkg::*;

  // bursts and buffers
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned BeatsW = 5;
  localparam int unsigned MaxReads = 8;
  localparam int unsigned MaxWrites = 8;
  localparam int unsigned RdBufDepth = 128;
  localparam int unsigned RdBufAddrW = 7;
  localparam int unsigned RdCountW = 8;
  localparam int unsigned RdOutDepth = 4;
  localparam int unsigned WrBufDepth = 32;
  localparam int unsigned BufCountW = 6;
  localparam int unsigned CmdSlots = 8;

  // bus word addressing
  localparam int unsigned BusWordAddrW = AxiAddrW - 3;
  localparam int unsigned PageWords = 512;
  localparam int unsigned PageWordW = 9;
  localparam int unsigned CmdWordsW = ByteLenW - 2;

  // fixed AXI attributes
  localparam logic [2:0] AxSizeWord = 3'd3;
  localparam logic [1:0] AxBurstIncr = 2'b01;
  localparam logic [3:0] AxCacheModifiable = 4'b0010;
  localparam logic [2:0] AxProtData = 3'b000;

  typedef struct packed {
    logic              share;
    logic [BeatsW-1:0] beats;
    logic              cmd_end;
    logic [StrbW-1:0]  last_strb;
    logic              key;
  } dpk_dma_burst_t;

  typedef struct packed {
    logic write;
    logic share;
    logic window_err;
    logic empty;
  } dpk_dma_track_t;

  typedef struct packed {
    logic             last;
    logic [StrbW-1:0] strb;
    logic [WordW-1:0] data;
  } dpk_dma_word_t;

  typedef struct packed {
    logic       last;
    logic [2:0] tail;
  } dpk_dma_frame_t;

  function automatic logic [StrbW-1:0] last_strb_of(input logic [2:0] tail_bytes);
    return (tail_bytes == 3'd0) ? {StrbW{1'b1}} : StrbW'((9'd1 << tail_bytes) - 9'd1);
  endfunction

  // bytes of a low-contiguous strobe, zero for a full word
  function automatic logic [2:0] tail_of(input logic [StrbW-1:0] strb);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < StrbW; i++) count = count + 4'(strb[i]);
    return count[2:0];
  endfunction

endpackage
