module dpk_host_axil
  import dpk_pkg::*;
  import dpk_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                s_axil_awvalid_i,
    output logic                s_axil_awready_o,
    input  logic [RegAddrW-1:2] s_axil_awaddr_i,
    input  logic                s_axil_wvalid_i,
    output logic                s_axil_wready_o,
    input  logic [RegDataW-1:0] s_axil_wdata_i,
    input  logic [         3:0] s_axil_wstrb_i,
    output logic                s_axil_bvalid_o,
    input  logic                s_axil_bready_i,
    output logic [         1:0] s_axil_bresp_o,
    input  logic                s_axil_arvalid_i,
    output logic                s_axil_arready_o,
    input  logic [RegAddrW-1:2] s_axil_araddr_i,
    output logic                s_axil_rvalid_o,
    input  logic                s_axil_rready_i,
    output logic [RegDataW-1:0] s_axil_rdata_o,
    output logic [         1:0] s_axil_rresp_o,

    output logic                axil_regs_write_o,
    output logic [RegAddrW-1:2] axil_regs_waddr_o,
    output logic [RegDataW-1:0] axil_regs_wdata_o,
    output logic [         3:0] axil_regs_wstrb_o,
    output logic [RegAddrW-1:2] axil_regs_raddr_o,
    input  logic [RegDataW-1:0] regs_axil_rdata_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // ready stays low until the first cycle after reset
  logic up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) up_q <= 1'b0;
    else if (!up_q) up_q <= 1'b1;
  end

  // write address and data holding
  logic aw_held_q, w_held_q, bvalid_q;
  logic [RegAddrW-1:2] waddr_q;
  logic [RegDataW-1:0] wdata_q;
  logic [3:0] wstrb_q;
  logic [1:0] bresp_q;
  logic aw_take, w_take, write_go, b_take;

  assign s_axil_awready_o = up_q && !aw_held_q && !bvalid_q;
  assign s_axil_wready_o = up_q && !w_held_q && !bvalid_q;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign write_go = aw_held_q && w_held_q;
  assign b_take = bvalid_q && s_axil_bready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aw_held_q <= 1'b0;
    else if (aw_take || write_go) aw_held_q <= aw_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) waddr_q <= '0;
    else if (aw_take) waddr_q <= s_axil_awaddr_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) w_held_q <= 1'b0;
    else if (w_take || write_go) w_held_q <= w_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_q <= '0;
      wstrb_q <= '0;
    end else if (w_take) begin
      wdata_q <= s_axil_wdata_i;
      wstrb_q <= s_axil_wstrb_i;
    end
  end

  // write response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bvalid_q <= 1'b0;
    else if (write_go || b_take) bvalid_q <= write_go;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bresp_q <= RespOkay;
    else if (write_go) bresp_q <= reg_mapped(waddr_q) ? RespOkay : RespSlverr;
  end

  assign axil_regs_write_o = write_go && reg_mapped(waddr_q);
  assign axil_regs_waddr_o = waddr_q;
  assign axil_regs_wdata_o = wdata_q;
  assign axil_regs_wstrb_o = wstrb_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;

  // read address, then data one cycle later
  logic ar_held_q, rvalid_q, ar_take, r_take;
  logic [RegAddrW-1:2] raddr_q;
  logic [RegDataW-1:0] rdata_q;
  logic [1:0] rresp_q;

  assign s_axil_arready_o = up_q && !ar_held_q && !rvalid_q;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign r_take = rvalid_q && s_axil_rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_held_q <= 1'b0;
    else if (ar_take || ar_held_q) ar_held_q <= ar_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) raddr_q <= '0;
    else if (ar_take) raddr_q <= s_axil_araddr_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rvalid_q <= 1'b0;
    else if (ar_held_q || r_take) rvalid_q <= ar_held_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      rresp_q <= RespOkay;
    end else if (ar_held_q) begin
      rdata_q <= reg_mapped(raddr_q) ? regs_axil_rdata_i : '0;
      rresp_q <= reg_mapped(raddr_q) ? RespOkay : RespSlverr;
    end
  end

  assign axil_regs_raddr_o = raddr_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = rresp_q;

endmodule
