module dpk_conv_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             clear_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  if (Depth == 0) begin : g_wire
    logic unused_control;

    // a zero-depth line is a wire, so its clock and controls go unused
    assign unused_control = ^{clk_i, rst_ni, en_i, clear_i};
    assign data_o = data_i;
  end else begin : g_regs
    logic [Width-1:0] stage_q[Depth];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int k = 0; k < Depth; k++) stage_q[k] <= '0;
      end else if (en_i || clear_i) begin
        stage_q[0] <= clear_i ? '0 : data_i;
        for (int k = 1; k < Depth; k++) stage_q[k] <= clear_i ? '0 : stage_q[k-1];
      end
    end

    assign data_o = stage_q[Depth-1];
  end

endmodule
