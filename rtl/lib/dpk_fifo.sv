module dpk_fifo #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned Width  = 64,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  logic [Width-1:0] slot_q[Depth];
  logic [PtrW-1:0] write_ptr_q, write_ptr_d;
  logic [PtrW-1:0] read_ptr_q, read_ptr_d;
  logic [CountW-1:0] count_q, count_d;
  logic push, pop, pointer_en;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = slot_q[read_ptr_q];

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign pointer_en = clear_i || push || pop;

  // pointers and count
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d = read_ptr_q;
    count_d = count_q;
    if (clear_i) begin
      write_ptr_d = '0;
      read_ptr_d = '0;
      count_d = '0;
    end else begin
      if (push) write_ptr_d = (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      if (pop) read_ptr_d = (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      if (push && !pop) count_d = count_q + 1'b1;
      else if (pop && !push) count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (pointer_en) begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      count_q <= count_d;
    end
  end

  // storage, zeroed by clear so no stale word outlives a job
  for (genvar i = 0; i < Depth; i++) begin : g_slot
    logic slot_en;
    assign slot_en = clear_i || (push && (write_ptr_q == PtrW'(i)));

    always_ff @(posedge clk_i) begin
      if (slot_en) slot_q[i] <= clear_i ? '0 : in_data_i;
    end
  end

  assign count_o = count_q;

endmodule
