`timescale 1ns / 10ps

module tb_dpk_xstart
  import dpk_pkg::*;
;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned RunCycles = 64;
  localparam int unsigned AlarmCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic alarm = 1'b0;

  logic axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid;
  logic [1:0] axil_bresp, axil_rresp;
  logic [31:0] axil_rdata;

  logic axi_awvalid, axi_wvalid, axi_wlast, axi_bready, axi_arvalid, axi_rready;
  logic [AxiIdW-1:0] axi_awid, axi_arid;
  logic [AxiAddrW-1:0] axi_awaddr, axi_araddr;
  logic [7:0] axi_awlen, axi_arlen;
  logic [2:0] axi_awsize, axi_arsize, axi_awprot, axi_arprot;
  logic [1:0] axi_awburst, axi_arburst;
  logic [3:0] axi_awcache, axi_arcache;
  logic [WordW-1:0] axi_wdata;
  logic [StrbW-1:0] axi_wstrb;

  logic entropy_ready;
  logic key_valid, key_share;
  logic [KeyW-1:0] key_data;
  logic [CtxW-1:0] key_ctx;
  logic irq;

  logic [13:0] control;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  dpk_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .alarm_i         (alarm),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i ('0),
      .s_axil_awprot_i ('0),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (axil_wready),
      .s_axil_wdata_i  ('0),
      .s_axil_wstrb_i  ('0),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_bresp_o  (axil_bresp),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i ('0),
      .s_axil_arprot_i ('0),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (1'b1),
      .s_axil_rdata_o  (axil_rdata),
      .s_axil_rresp_o  (axil_rresp),
      .m_axi_awvalid_o (axi_awvalid),
      .m_axi_awready_i (1'b0),
      .m_axi_awid_o    (axi_awid),
      .m_axi_awaddr_o  (axi_awaddr),
      .m_axi_awlen_o   (axi_awlen),
      .m_axi_awsize_o  (axi_awsize),
      .m_axi_awburst_o (axi_awburst),
      .m_axi_awcache_o (axi_awcache),
      .m_axi_awprot_o  (axi_awprot),
      .m_axi_wvalid_o  (axi_wvalid),
      .m_axi_wready_i  (1'b0),
      .m_axi_wdata_o   (axi_wdata),
      .m_axi_wstrb_o   (axi_wstrb),
      .m_axi_wlast_o   (axi_wlast),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (axi_bready),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   ('0),
      .m_axi_arvalid_o (axi_arvalid),
      .m_axi_arready_i (1'b0),
      .m_axi_arid_o    (axi_arid),
      .m_axi_araddr_o  (axi_araddr),
      .m_axi_arlen_o   (axi_arlen),
      .m_axi_arsize_o  (axi_arsize),
      .m_axi_arburst_o (axi_arburst),
      .m_axi_arcache_o (axi_arcache),
      .m_axi_arprot_o  (axi_arprot),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (axi_rready),
      .m_axi_rid_i     ('0),
      .m_axi_rdata_i   ('0),
      .m_axi_rresp_i   ('0),
      .m_axi_rlast_i   (1'b0),
      .entropy_valid_i (1'b0),
      .entropy_ready_o (entropy_ready),
      .entropy_data_i  ('0),
      .key_valid_o     (key_valid),
      .key_ready_i     (1'b0),
      .key_data_o      (key_data),
      .key_ctx_o       (key_ctx),
      .key_share_o     (key_share),
      .irq_o           (irq)
  );

  assign control = {
    irq,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    key_valid,
    entropy_ready,
    1'b0
  };

  // every control output known from the second reset cycle on, and no transfer offered in reset
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(control)) begin
      errors++;
      $display("ERROR %s cycle %0d: unknown control output %b", phase, cycle, control);
    end
  endtask

  initial begin
    for (int unsigned c = 0; c < ResetCycles; c++) begin
      @(negedge clk);
      if (c >= 1) begin
        check_known("reset", c);
        if (axil_awready || axil_wready || axil_arready || axi_rready || entropy_ready || key_valid) begin
          errors++;
          $display("ERROR reset cycle %0d: a port accepts or offers a transfer in reset", c);
        end
      end
    end
    rst_n = 1'b1;
    for (int unsigned c = 0; c < RunCycles; c++) begin
      @(negedge clk);
      check_known("run", c);
    end

    // an alarm pulse between two rising edges still reaches the interrupt
    if (irq !== 1'b0) begin
      errors++;
      $display("ERROR irq_o is %b before the alarm", irq);
    end
    @(posedge clk);
    #0.3 alarm = 1'b1;
    #0.5 alarm = 1'b0;
    for (int unsigned c = 0; c < AlarmCycles && irq !== 1'b1; c++) @(negedge clk);
    if (irq !== 1'b1) begin
      errors++;
      $display("ERROR irq_o stays %b after an alarm pulse shorter than the clock period", irq);
    end

    if (errors == 0) $display("PASS x-start: control outputs known in reset and for %0d cycles after, short alarm seen", RunCycles);
    else $error("x-start: %0d errors", errors);
    $finish;
  end

endmodule
