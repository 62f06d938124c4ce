module dpk_lib_ram_1p_bench #(
    parameter int unsigned Depth  = 32,
    parameter int unsigned Width  = 64,
    parameter int unsigned Banks  = 0,
    parameter int unsigned Slices = 0,
    parameter int unsigned Cycles = 4000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output logic        done_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic cs, we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata, rdata;
  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expected;
  bit read_seen;
  int unsigned select_errors;
  int unsigned macro_selects;

  dpk_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cs_i   (cs),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // one bank per access, or every slice, and nothing while cs is low
  if (Banks != 0) begin : g_banks
    logic [Banks-1:0] bank_ce;
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      assign bank_ce[b] = u_ram.g_banked.g_bank[b].u_macro.ce_in;
    end
    always @(negedge clk_i) begin
      if ($countones(bank_ce) != (cs ? 1 : 0)) select_errors++;
      if (bank_ce != '0) macro_selects++;
    end
  end else if (Slices != 0) begin : g_slices
    logic [Slices-1:0] slice_ce;
    for (genvar s = 0; s < Slices; s++) begin : g_slice
      assign slice_ce[s] = u_ram.g_sliced.g_slice[s].u_macro.ce_in;
    end
    always @(negedge clk_i) begin
      if (slice_ce != (cs ? {Slices{1'b1}} : '0)) select_errors++;
      if (slice_ce != '0) macro_selects++;
    end
  end else begin : g_flops
    always @(negedge clk_i) if (cs) macro_selects++;
  end

  initial begin
    errors_o = 0;
    select_errors = 0;
    macro_selects = 0;
    done_o = 1'b0;
    read_seen = 1'b0;
    cs = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // fill through the port so every word is known
    for (int unsigned a = 0; a < Depth; a++) begin
      @(posedge clk_i);
      #1;
      cs = 1'b1;
      we = 1'b1;
      addr = AddrW'(a);
      wdata = Width'({$urandom, $urandom});
      model[a] = wdata;
    end

    // random traffic, read data checked every cycle against the last read
    for (int unsigned i = 0; i < Cycles; i++) begin
      @(posedge clk_i);
      #1;
      if (read_seen && (rdata !== expected)) begin
        if (errors_o < 5) $error("%0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
        errors_o++;
      end
      cs = ($urandom % 4) != 0;
      we = ($urandom % 3) == 0;
      addr = AddrW'($urandom % Depth);
      wdata = Width'({$urandom, $urandom});
      if (cs && !we) begin
        expected  = model[addr];
        read_seen = 1'b1;
      end
      if (cs && we) model[addr] = wdata;
    end
    @(posedge clk_i);
    #1;
    cs = 1'b0;
    @(posedge clk_i);
    if (select_errors != 0)
      $error("%0dx%0d: %0d cycles with wrong macro selects", Depth, Width, select_errors);
    if (macro_selects == 0) $error("%0dx%0d: no access reached the array", Depth, Width);
    errors_o += select_errors + ((macro_selects == 0) ? 1 : 0);
    done_o = 1'b1;
  end

endmodule
