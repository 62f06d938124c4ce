module dpk_lib_ram_1r1w_bench #(
    parameter int unsigned Depth  = 32,
    parameter int unsigned Width  = 64,
    parameter int unsigned Banks  = 0,
    parameter int unsigned Cycles = 4000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output logic        done_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic rd_cs, wr_cs;
  logic [AddrW-1:0] rd_addr, wr_addr;
  logic [Width-1:0] wr_data, rd_data;
  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expected;
  bit read_seen;
  int unsigned select_errors;

  dpk_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_cs_i  (rd_cs),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_cs_i  (wr_cs),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  if (Banks != 0) begin : g_banks
    logic [Banks-1:0] read_en, write_en;
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      assign read_en[b]  = u_ram.g_banked.g_bank[b].u_macro.ren_in;
      assign write_en[b] = u_ram.g_banked.g_bank[b].u_macro.wen_in;
    end
    always @(negedge clk_i) begin
      if ($countones(read_en) != (rd_cs ? 1 : 0)) select_errors++;
      if ($countones(write_en) != (wr_cs ? 1 : 0)) select_errors++;
    end
  end

  initial begin
    errors_o = 0;
    select_errors = 0;
    done_o = 1'b0;
    read_seen = 1'b0;
    rd_cs = 1'b0;
    wr_cs = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;

    for (int unsigned a = 0; a < Depth; a++) begin
      @(posedge clk_i);
      #1;
      wr_cs = 1'b1;
      wr_addr = AddrW'(a);
      wr_data = Width'({$urandom, $urandom});
      model[a] = wr_data;
    end

    // reads and writes together, a read of the word being written returns the old word
    for (int unsigned i = 0; i < Cycles; i++) begin
      @(posedge clk_i);
      #1;
      if (read_seen && (rd_data !== expected)) begin
        if (errors_o < 5) begin
          $error("%0dx%0d 1r1w: read %h, expected %h", Depth, Width, rd_data, expected);
        end
        errors_o++;
      end
      rd_cs   = ($urandom % 3) != 0;
      wr_cs   = ($urandom % 2) != 0;
      rd_addr = AddrW'($urandom % Depth);
      wr_addr = (($urandom % 8) == 0) ? rd_addr : AddrW'($urandom % Depth);
      wr_data = Width'({$urandom, $urandom});
      if (rd_cs) begin
        expected  = model[rd_addr];
        read_seen = 1'b1;
      end
      if (wr_cs) model[wr_addr] = wr_data;
    end
    @(posedge clk_i);
    #1;
    rd_cs = 1'b0;
    wr_cs = 1'b0;
    @(posedge clk_i);
    if (select_errors != 0)
      $error("%0dx%0d 1r1w: %0d wrong macro selects", Depth, Width, select_errors);
    errors_o += select_errors;
    done_o = 1'b1;
  end

endmodule
