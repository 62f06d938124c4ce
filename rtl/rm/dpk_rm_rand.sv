module dpk_rm_rand
  import dpk_rm_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 en_i,
    input  logic                 clear_i,
    input  logic                 lane_valid_i,
    input  logic                 a2b_valid_i,
    input  logic                 abs_valid_i,
    input  logic [     IdxW-1:0] cmp_valid_i,
    input  logic [RandUsedW-1:0] draw_i,
    output logic                 need_o,
    output logic [ GadRandW-1:0] rand_o
);

  // Which gadget positions work on data in this cycle, from the valid flags alone. The lines move
  // with the pipeline, so position i of a skewed adder follows its operands' entry by i cycles.
  localparam int unsigned A2BLineW = ArithW - 1;
  localparam int unsigned AbsLineW = MagW - 1;
  localparam int unsigned CmpLineW = MagW + 1;

  logic flop_en;

  assign flop_en = en_i || clear_i;

  logic [ArithW-1:1] a2b_line_q;
  logic [  MagW-1:1] abs_line_q;
  logic [ArithW-1:0] a2b_busy;
  logic [  MagW-1:0] abs_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2b_line_q <= '0;
      abs_line_q <= '0;
    end else if (flop_en) begin
      a2b_line_q <= clear_i ? '0 : A2BLineW'({a2b_line_q, a2b_valid_i});
      abs_line_q <= clear_i ? '0 : AbsLineW'({abs_line_q, abs_valid_i});
    end
  end

  assign a2b_busy = {a2b_line_q, a2b_valid_i};
  assign abs_busy = {abs_line_q, abs_valid_i};

  // a compare level takes every second record as the right entry of a pair; its select follows
  // the pair by MagW + 1 cycles
  logic [IdxW-1:0] issue, pick_due;
  logic [IdxW-1:0][MagW-1:0] cmp_busy;

  for (genvar t = 0; t < IdxW; t++) begin : g_level
    logic pair_q;
    logic [MagW+1:1] line_q;

    assign issue[t] = cmp_valid_i[t] && pair_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pair_q <= 1'b0;
        line_q <= '0;
      end else if (flop_en) begin
        pair_q <= !clear_i && (pair_q ^ cmp_valid_i[t]);
        line_q <= clear_i ? '0 : CmpLineW'({line_q, issue[t]});
      end
    end

    assign cmp_busy[t] = {line_q[MagW-1:1], issue[t]};
    assign pick_due[t] = line_q[MagW+1];

    logic unused_line;
    assign unused_line = line_q[MagW];
  end

  // gate of every gadget bit
  logic [GadRandW-1:0] gate;

  for (genvar j = 0; j < GadRandW; j++) begin : g_gate
    if (j < GadA2BLsb) begin : g_b2a
      assign gate[j] = lane_valid_i;
    end else if (j < GadAbsLsb) begin : g_a2b
      assign gate[j] = a2b_busy[(j-GadA2BLsb)%ArithW];
    end else if (j < GadCmpLsb) begin : g_abs
      assign gate[j] = abs_busy[j-GadAbsLsb];
    end else begin : g_cmp
      localparam int unsigned Level = cmp_level(j);
      localparam int unsigned K = j - cmp_gadget_lsb(Level);
      if (K < CmpAddRandW) begin : g_add
        assign gate[j] = cmp_busy[Level][K%MagW];
      end else begin : g_pick
        assign gate[j] = pick_due[Level];
      end
    end
  end

  // each gadget bit takes its draw bit only while its gadget works on data
  for (genvar j = 0; j < GadRandW; j++) begin : g_rand
    assign rand_o[j] = gate[j] && draw_i[draw_source(j)];
  end

  assign need_o = |gate;

endmodule
