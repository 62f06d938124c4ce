module dpk_axil_chk
  import dpk_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                s_axil_awvalid_i,
    input logic                s_axil_awready_o,
    input logic [RegAddrW-1:0] s_axil_awaddr_i,
    input logic [         2:0] s_axil_awprot_i,
    input logic                s_axil_wvalid_i,
    input logic                s_axil_wready_o,
    input logic [RegDataW-1:0] s_axil_wdata_i,
    input logic [         3:0] s_axil_wstrb_i,
    input logic                s_axil_bvalid_o,
    input logic                s_axil_bready_i,
    input logic [         1:0] s_axil_bresp_o,
    input logic                s_axil_arvalid_i,
    input logic                s_axil_arready_o,
    input logic [RegAddrW-1:0] s_axil_araddr_i,
    input logic [         2:0] s_axil_arprot_i,
    input logic                s_axil_rvalid_o,
    input logic                s_axil_rready_i,
    input logic [RegDataW-1:0] s_axil_rdata_o,
    input logic [         1:0] s_axil_rresp_o
);

  localparam int unsigned CountW = 8;

  logic aw_hs, w_hs, b_hs, ar_hs, r_hs;
  logic [CountW-1:0] aw_count_q, w_count_q, b_count_q, ar_count_q, r_count_q;
  logic in_reset_q = 1'b0;

  assign aw_hs = s_axil_awvalid_i && s_axil_awready_o;
  assign w_hs  = s_axil_wvalid_i && s_axil_wready_o;
  assign b_hs  = s_axil_bvalid_o && s_axil_bready_i;
  assign ar_hs = s_axil_arvalid_i && s_axil_arready_o;
  assign r_hs  = s_axil_rvalid_o && s_axil_rready_i;

  // accepted requests and responses, wrapping counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
      ar_count_q <= '0;
      r_count_q  <= '0;
    end else begin
      aw_count_q <= aw_count_q + CountW'(aw_hs);
      w_count_q  <= w_count_q + CountW'(w_hs);
      b_count_q  <= b_count_q + CountW'(b_hs);
      ar_count_q <= ar_count_q + CountW'(ar_hs);
      r_count_q  <= r_count_q + CountW'(r_hs);
    end
  end

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // The flag starts low from its declaration, so that random initial state cannot arm the check
  // at the first edge. It is a plain always block because Verilator refuses an initial value on a
  // register of an always_ff block.
  always @(posedge clk_i) in_reset_q <= !rst_ni;

  // subordinate responses hold until taken
  b_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(
      s_axil_bresp_o
  ));

  r_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o &&
      $stable(
      {s_axil_rdata_o, s_axil_rresp_o}
  ));

  // a response needs its request, address and data both for a write
  b_after_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid_o |-> (aw_count_q != b_count_q) && (w_count_q != b_count_q));

  r_after_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axil_rvalid_o |-> ar_count_q != r_count_q);

  b_resp_code_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid_o |-> s_axil_bresp_o inside {2'b00, 2'b10});

  r_resp_code_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid_o |-> s_axil_rresp_o inside {2'b00, 2'b10});

  slverr_reads_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid_o && (s_axil_rresp_o == 2'b10) |-> s_axil_rdata_o == '0);

  outputs_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o, s_axil_arready_o, s_axil_rvalid_o}
  ));

  // manager side rules, which the driver must keep
  aw_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i &&
      $stable(
      {s_axil_awaddr_i, s_axil_awprot_i}
  ));

  w_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i &&
      $stable(
      {s_axil_wdata_i, s_axil_wstrb_i}
  ));

  ar_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i &&
      $stable(
      {s_axil_araddr_i, s_axil_arprot_i}
  ));

  // nothing is accepted in reset, from the second reset edge on because a reset present from
  // time zero reaches the flops only at the first edge
  quiet_in_reset_a :
  assert property (@(posedge clk_i)
      !rst_ni && in_reset_q |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o &&
      !s_axil_bvalid_o && !s_axil_rvalid_o);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_host dpk_axil_chk u_axil_chk (.*);
