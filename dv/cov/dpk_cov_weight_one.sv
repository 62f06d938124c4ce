module dpk_cov_weight_one
  import dpk_pkg::*;
(
    input logic       clk_i,
    input logic       host_seq_start,
    input dpk_desc_t  host_seq_desc,
    input dpk_param_t host_seq_param
);

  // jobs the sequencer starts with omega = 1
  logic keygen_start;
  logic encaps_start;
  logic decaps_start;

  assign keygen_start = host_seq_start && host_seq_param.omega == 8'd1
      && host_seq_desc.opcode == OpKeygen;
  assign encaps_start = host_seq_start && host_seq_param.omega == 8'd1
      && host_seq_desc.opcode == OpEncaps;
  assign decaps_start = host_seq_start && host_seq_param.omega == 8'd1
      && host_seq_desc.opcode == OpDecaps;

  // key generation on each lane count, without and with hiding
  cov_keygen_lanes1 :
  cover property (@(posedge clk_i)
      keygen_start && host_seq_desc.lanes_log2 == 2'd0 && !host_seq_desc.hiding);
  cov_keygen_lanes2 :
  cover property (@(posedge clk_i)
      keygen_start && host_seq_desc.lanes_log2 == 2'd1 && !host_seq_desc.hiding);
  cov_keygen_lanes4 :
  cover property (@(posedge clk_i)
      keygen_start && host_seq_desc.lanes_log2 == 2'd2 && !host_seq_desc.hiding);
  cov_keygen_lanes1_hiding :
  cover property (@(posedge clk_i)
      keygen_start && host_seq_desc.lanes_log2 == 2'd0 && host_seq_desc.hiding);
  cov_keygen_lanes2_hiding :
  cover property (@(posedge clk_i)
      keygen_start && host_seq_desc.lanes_log2 == 2'd1 && host_seq_desc.hiding);
  cov_keygen_lanes4_hiding :
  cover property (@(posedge clk_i)
      keygen_start && host_seq_desc.lanes_log2 == 2'd2 && host_seq_desc.hiding);

  cov_encaps :
  cover property (@(posedge clk_i) encaps_start);
  cov_decaps :
  cover property (@(posedge clk_i) decaps_start);

endmodule

bind dpk_top dpk_cov_weight_one u_cov_weight_one (
    .clk_i         (clk_i),
    .host_seq_start(host_seq_start),
    .host_seq_desc (host_seq_desc),
    .host_seq_param(host_seq_param)
);
