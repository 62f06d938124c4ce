package dpk_host_pkg;

  import dpk_pkg::*;

  localparam int unsigned NumGlobalRegs = 8;
  localparam int unsigned CtxBlockFirst = 32'(RegCtxBase) >> 6;
  localparam int unsigned CtxBlockLast = CtxBlockFirst + NumCtx - 1;
  localparam int unsigned WordCountBits = 5;
  localparam int unsigned SlotAddrW = AxiAddrW + 1;

  // global register values
  localparam logic [7:0] CutoffReset = 8'd16;
  localparam logic [7:0] CutoffMin = 8'd2;
  localparam logic [15:0] ReseedLimitReset = 16'd36864;

  // context control bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned CtrlIrqEn = 2;

  // buffer sizes in bytes
  localparam int unsigned KeyShareBytes = 32;

  // parameter limits
  localparam int unsigned NMin = 64;
  localparam int unsigned ThresholdLimit = 1 << 24;
  localparam int unsigned CoefBudget = 512;
  localparam int unsigned HidingMinWords = 16;
  localparam int unsigned MessageMaxBytes = 32;

  typedef struct packed {
    logic [15:0] reseed_limit;
    logic [7:0]  cutoff;
  } dpk_prng_cfg_t;

  // one context's register state
  typedef struct packed {
    logic [AxiAddrW-1:0] desc_base;
    logic [RingIdxW-1:0] desc_size;
    logic [RingIdxW-1:0] desc_tail;
    logic [RingIdxW-1:0] desc_head;
    logic [AxiAddrW-1:0] cpl_base;
    logic [RingIdxW-1:0] cpl_size;
    logic [RingIdxW-1:0] cpl_tail;
    logic [RingIdxW-1:0] cpl_head;
    logic [AxiAddrW-1:0] win_base;
    logic [AxiAddrW-1:0] win_end;
    logic                enable;
    logic                abort_req;
    logic                irq_en;
    logic                fault;
    logic [7:0]          last_status;
    logic [1:0]          irq;
  } dpk_host_ctx_t;

  // job events reported to the register file
  typedef struct packed {
    logic            admit;
    logic            desc_fetch;
    logic            cpl_written;
    logic            ring_fault;
    logic [CtxW-1:0] ctx;
    dpk_status_e     status;
  } dpk_host_event_t;

  // job engine states
  typedef enum logic [4:0] {
    JobIdle,
    JobSnap,
    JobSlot,
    JobRing,
    JobDescCmd,
    JobDescRead,
    JobDescCheck,
    JobParamCmd,
    JobParamRead,
    JobParamCheck,
    JobBufCheck,
    JobStart,
    JobRun,
    JobCplWait,
    JobCplCmd,
    JobCplData,
    JobCplDone,
    JobSettle
  } dpk_host_job_e;

  function automatic logic [RingIdxW-1:0] ring_next(input logic [RingIdxW-1:0] index,
                                                    input logic [RingIdxW-1:0] size);
    logic [RingIdxW:0] bumped;
    bumped = {1'b0, index} + 1'b1;
    return (bumped >= {1'b0, size}) ? '0 : bumped[RingIdxW-1:0];
  endfunction

  // base <= addr and addr + bytes <= end, without wrap
  function automatic logic in_window(
      input logic [SlotAddrW-1:0] addr, input logic [ByteLenW-1:0] bytes,
      input logic [AxiAddrW-1:0] base, input logic [AxiAddrW-1:0] limit);
    logic [SlotAddrW:0] stop;
    stop = {1'b0, addr} + (SlotAddrW + 1)'(bytes);
    return ({1'b0, addr} >= (SlotAddrW + 1)'(base)) && (stop <= (SlotAddrW + 1)'(limit));
  endfunction

  // the two low address bits select no register
  function automatic logic reg_mapped(input logic [RegAddrW-1:2] word);
    logic [5:0] block;
    block = word[RegAddrW-1:6];
    if (word[RegAddrW-1:8] == '0) return word[7:2] < 6'(NumGlobalRegs);
    if (block >= 6'(CtxBlockFirst) && block <= 6'(CtxBlockLast)) return word[5:2] <= CtxIrq[5:2];
    return 1'b0;
  endfunction

endpackage
