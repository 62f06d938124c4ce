module dpk_cov_plan_a
  import dpk_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        awvalid,
    input logic        awready,
    input logic [11:0] awaddr,
    input logic        wvalid,
    input logic        wready,
    input logic        arvalid,
    input logic        arready,
    input logic [11:0] araddr,
    input logic [ 1:0] irq_case,
    input logic        order_done,
    input logic [ 4:0] order_mask,
    input logic        health_done,
    input logic [ 7:0] health_cutoff,
    input logic [ 1:0] health_place,
    input logic        health_pass,
    input logic        race_done,
    input logic [ 2:0] race_kind,
    input logic        race_seen,
    input logic        race_window,
    input logic        race_wrap,
    input logic        race_boundary
);

  localparam logic [1:0] AccessRw = 2'd0;
  localparam logic [1:0] AccessRo = 2'd1;
  localparam logic [1:0] AccessW1c = 2'd2;
  localparam logic [1:0] AccessOther = 2'd3;

  function automatic logic [1:0] access_of(input logic [11:0] addr);
    logic [11:0] offset;
    if (addr < RegCtxBase) begin
      case ({addr[11:2], 2'b00})
        RegId, RegVersion, RegStatus, RegIrqStatus: return AccessRo;
        RegEntropyCutoff, RegReseedLimit, 12'h01C: return AccessRw;
        default: return AccessOther;
      endcase
    end
    if (addr >= RegCtxBase + 12'(NumCtx * CtxStride)) return AccessOther;
    offset = 12'((addr - RegCtxBase) % CtxStride) & 12'hFFC;
    case (offset)
      12'(CtxDescHead), 12'(CtxCplTail), 12'(CtxStatus): return AccessRo;
      12'(CtxIrq): return AccessW1c;
      default: return offset > 12'(CtxIrq) ? AccessOther : AccessRw;
    endcase
  endfunction

  // a read and a whole write of one register accepted in one cycle
  logic collide;
  logic [1:0] collide_access;

  assign collide = rst_ni && awvalid && awready && wvalid && wready && arvalid && arready
      && awaddr[11:2] == araddr[11:2];
  assign collide_access = access_of(araddr);

  cov_collide_rw : cover property (@(posedge clk_i) collide && collide_access == AccessRw);
  cov_collide_ro : cover property (@(posedge clk_i) collide && collide_access == AccessRo);
  cov_collide_w1c : cover property (@(posedge clk_i) collide && collide_access == AccessW1c);

  // a W1C of a set DONE against a new completion: cleared first, met, cleared after
  cov_irq_clear_before_set : cover property (@(posedge clk_i) irq_case == 2'd1);
  cov_irq_clear_with_set : cover property (@(posedge clk_i) irq_case == 2'd2);
  cov_irq_clear_after_set : cover property (@(posedge clk_i) irq_case == 2'd3);

  // each pair of failing admission checks, bit 0 DESC up to bit 4 WINDOW on a buffer
  cov_order_desc_param_window :
  cover property (@(posedge clk_i) order_done && order_mask == 5'b00011);
  cov_order_desc_param_bus : cover property (@(posedge clk_i) order_done && order_mask == 5'b00101);
  cov_order_desc_param : cover property (@(posedge clk_i) order_done && order_mask == 5'b01001);
  cov_order_desc_buffer_window :
  cover property (@(posedge clk_i) order_done && order_mask == 5'b10001);
  cov_order_param_window_param_bus :
  cover property (@(posedge clk_i) order_done && order_mask == 5'b00110);
  cov_order_param_window_param :
  cover property (@(posedge clk_i) order_done && order_mask == 5'b01010);
  cov_order_param_window_buffer_window :
  cover property (@(posedge clk_i) order_done && order_mask == 5'b10010);
  cov_order_param_bus_param :
  cover property (@(posedge clk_i) order_done && order_mask == 5'b01100);
  cov_order_param_bus_buffer_window :
  cover property (@(posedge clk_i) order_done && order_mask == 5'b10100);
  cov_order_param_buffer_window :
  cover property (@(posedge clk_i) order_done && order_mask == 5'b11000);
  cov_order_all : cover property (@(posedge clk_i) order_done && order_mask == 5'b11111);

  // ENTROPY for runs from the reseed words and from the draws at each cutoff, and the longest
  // run that passes
  logic health_stop;
  logic health_reseed;
  logic health_draw;

  assign health_stop = health_done && !health_pass;
  assign health_reseed = health_stop && health_place == 2'd0;
  assign health_draw = health_stop && health_place == 2'd1;

  cov_entropy_cutoff0_reseed :
  cover property (@(posedge clk_i) health_reseed && health_cutoff == 8'd0);
  cov_entropy_cutoff0_draw : cover property (@(posedge clk_i) health_draw && health_cutoff == 8'd0);
  cov_entropy_cutoff1_reseed :
  cover property (@(posedge clk_i) health_reseed && health_cutoff == 8'd1);
  cov_entropy_cutoff1_draw : cover property (@(posedge clk_i) health_draw && health_cutoff == 8'd1);
  cov_entropy_cutoff2_reseed :
  cover property (@(posedge clk_i) health_reseed && health_cutoff == 8'd2);
  cov_entropy_cutoff2_draw : cover property (@(posedge clk_i) health_draw && health_cutoff == 8'd2);
  cov_entropy_cutoff16_reseed :
  cover property (@(posedge clk_i) health_reseed && health_cutoff == 8'd16);
  cov_entropy_cutoff16_draw :
  cover property (@(posedge clk_i) health_draw && health_cutoff == 8'd16);
  cov_entropy_cutoff255_reseed :
  cover property (@(posedge clk_i) health_reseed && health_cutoff == 8'd255);
  cov_entropy_cutoff255_draw :
  cover property (@(posedge clk_i) health_draw && health_cutoff == 8'd255);
  cov_entropy_cutoff16_pass :
  cover property (@(posedge clk_i) health_done && health_pass && health_cutoff == 8'd16);
  cov_entropy_cutoff255_pass :
  cover property (@(posedge clk_i) health_done && health_pass && health_cutoff == 8'd255);

  // doorbells around an admission: taken by it, missed and taken in a later round, and the
  // boundary between the two one cycle apart
  cov_doorbell_seen :
  cover property (@(posedge clk_i) race_done && race_kind == 3'd0 && race_window && race_seen);
  cov_doorbell_missed :
  cover property (@(posedge clk_i) race_done && race_kind == 3'd0 && race_window && !race_seen);
  cov_doorbell_at_admission : cover property (@(posedge clk_i) race_boundary);
  cov_doorbell_second_pending : cover property (@(posedge clk_i) race_done && race_kind == 3'd1);
  cov_doorbell_own_context : cover property (@(posedge clk_i) race_done && race_kind == 3'd2);
  cov_doorbell_several : cover property (@(posedge clk_i) race_done && race_kind == 3'd3);
  cov_doorbell_ring_wrap :
  cover property (@(posedge clk_i) race_done && race_kind == 3'd0 && race_wrap);
  cov_doorbell_random : cover property (@(posedge clk_i) race_done && race_kind == 3'd4);

endmodule

bind tb_dpk_top dpk_cov_plan_a u_cov_plan_a (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .awvalid      (s_axil_awvalid),
    .awready      (s_axil_awready),
    .awaddr       (s_axil_awaddr),
    .wvalid       (s_axil_wvalid),
    .wready       (s_axil_wready),
    .arvalid      (s_axil_arvalid),
    .arready      (s_axil_arready),
    .araddr       (s_axil_araddr),
    .irq_case     (collide_irq_case),
    .order_done   (order_done),
    .order_mask   (order_mask),
    .health_done  (health_done),
    .health_cutoff(health_cutoff),
    .health_place (health_place),
    .health_pass  (health_pass),
    .race_done    (race_done),
    .race_kind    (race_kind),
    .race_seen    (race_seen),
    .race_window  (race_window),
    .race_wrap    (race_wrap),
    .race_boundary(race_boundary)
);
