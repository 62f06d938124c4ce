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

endpackage
