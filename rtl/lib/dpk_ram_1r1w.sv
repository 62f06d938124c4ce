module dpk_ram_1r1w #(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             rd_cs_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,
    input  logic             wr_cs_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned BankDepth = 64;
  localparam int unsigned BankAddrW = 6;

  // Register files of 128 words and more are built from 64-word macros. The 128-word macro's
  // pins sit too close to its own power rails for the router to reach them cleanly.
  if ((Width == 64) && (Depth * Width > FlopBits) && (Depth % BankDepth == 0)) begin : g_banked
    localparam int unsigned Banks = Depth / BankDepth;
    localparam int unsigned BankSelW = AddrW - BankAddrW;

    logic [BankSelW-1:0] rd_bank_sel;
    logic [BankSelW-1:0] wr_bank_sel;
    logic [BankSelW-1:0] rd_bank_sel_q;
    logic [Width-1:0] bank_rdata[Banks];

    assign rd_bank_sel = rd_addr_i[AddrW-1:BankAddrW];
    assign wr_bank_sel = wr_addr_i[AddrW-1:BankAddrW];

    // only the addressed bank sees an enable
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_cs_i && (rd_bank_sel == BankSelW'(b))),
          .raddr_in (rd_addr_i[BankAddrW-1:0]),
          .rdata_out(bank_rdata[b]),
          .wclk     (clk_i),
          .wen_in   (wr_cs_i && (wr_bank_sel == BankSelW'(b))),
          .waddr_in (wr_addr_i[BankAddrW-1:0]),
          .wdata_in (wr_data_i),
          .wmask_in ({Width{1'b1}})
      );
    end

    // read data select follows the macro's one-cycle read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) rd_bank_sel_q <= '0;
      else if (rd_cs_i) rd_bank_sel_q <= rd_bank_sel;
    end

    assign rd_data_o = bank_rdata[rd_bank_sel_q];

  end else if (Depth * Width <= FlopBits) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_cs_i) mem_q[wr_addr_i] <= wr_data_i;
    end

    // a read of the address being written returns the old word, as the macro does
    always_ff @(posedge clk_i) begin
      if (rd_cs_i) rd_data_q <= mem_q[rd_addr_i];
    end

    assign rd_data_o = rd_data_q;

    logic unused_reset;
    assign unused_reset = rst_ni;

  end else begin : g_unsupported
    $error("dpk_ram_1r1w: no macro mapping for %0d x %0d", Depth, Width);
  end

endmodule
