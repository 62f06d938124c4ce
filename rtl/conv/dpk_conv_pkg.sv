package dpk_conv_pkg;

  import dpk_pkg::*;

  // submodn
  localparam int unsigned SubModNW = NW;
  localparam int unsigned SubModNRandW = SubModNW + 1;

  // request to result, in unstalled cycles, for a given width
  function automatic int unsigned submodn_latency(input int unsigned width);
    return 4 * width + 2;
  endfunction

  localparam int unsigned SubModNLatency = submodn_latency(SubModNW);

  // sampler conversions
  localparam int unsigned B2AW = 32;
  localparam int unsigned SampleW = 24;
  localparam int unsigned ReduceW = 18;
  localparam int unsigned A2BW = ReduceW;

  localparam int unsigned B2ARandW = 3 * B2AW;
  localparam int unsigned A2BRandW = 2 * A2BW;
  localparam int unsigned ReduceRandW = 5 * ReduceW;
  localparam int unsigned ConvRandW = B2ARandW + A2BRandW + ReduceRandW;

  localparam int unsigned B2ALatency = B2AW + 3;
  localparam int unsigned A2BLatency = A2BW + 2;
  localparam int unsigned ReduceLatency = 3 * (ReduceW + 2);
  localparam int unsigned RedLatency = A2BLatency + ReduceLatency;

  // sampler to conversion ports, one per share domain
  typedef struct packed {
    logic            valid;
    logic [B2AW-1:0] value;
  } dpk_conv_b2a_in_t;

  typedef struct packed {
    logic            valid;
    logic [B2AW-1:0] arith;
    logic            carry_sample;
    logic            carry_word;
  } dpk_conv_b2a_out_t;

  typedef struct packed {
    logic            valid;
    logic [A2BW-1:0] arith;
    logic            carry;
  } dpk_conv_red_in_t;

  typedef struct packed {
    logic          valid;
    logic [NW-1:0] index;
  } dpk_conv_red_out_t;

endpackage
