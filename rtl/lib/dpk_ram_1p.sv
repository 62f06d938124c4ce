module dpk_ram_1p #(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             cs_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned BankDepth = 256;
  localparam int unsigned BankAddrW = 8;

  if ((Width == 64) && ((Depth == 1024) || (Depth == 2048))) begin : g_banked
    localparam int unsigned Banks = Depth / BankDepth;
    localparam int unsigned BankSelW = AddrW - BankAddrW;

    logic [BankSelW-1:0] bank_sel;
    logic [BankSelW-1:0] bank_sel_q;
    logic [Width-1:0] bank_rdata[Banks];

    assign bank_sel = addr_i[AddrW-1:BankAddrW];

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (cs_i && (bank_sel == BankSelW'(b))),
          .we_in  (we_i),
          .addr_in(addr_i[BankAddrW-1:0]),
          .wd_in  (wdata_i),
          .rd_out (bank_rdata[b])
      );
    end

    // output select follows the last read only
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) bank_sel_q <= '0;
      else if (cs_i && !we_i) bank_sel_q <= bank_sel;
    end

    assign rdata_o = bank_rdata[bank_sel_q];

  end else if ((Width == 16) && (Depth == 512)) begin : g_sliced
    for (genvar s = 0; s < 2; s++) begin : g_slice
      fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (cs_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[8*s+:8]),
          .rd_out (rdata_o[8*s+:8])
      );
    end

  end else if (Depth * Width <= FlopBits) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (cs_i && we_i) mem_q[addr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) rdata_q <= '0;
      else if (cs_i && !we_i) rdata_q <= mem_q[addr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_unsupported
    $error("dpk_ram_1p: no macro mapping for %0d x %0d", Depth, Width);
  end

endmodule
