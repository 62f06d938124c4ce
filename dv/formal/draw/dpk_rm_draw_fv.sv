module dpk_rm_draw_fv
  import dpk_pkg::*;
  import dpk_rm_pkg::*;
(
    input logic                        clk_i,
    input logic                        en_in,
    input logic                        clear_in,
    input logic                        start_in,
    input dpk_rm_cmd_t                 cmd_in,
    input dpk_param_t                  param_in,
    input logic        [    WordW-1:0] acc0_rdata_in,
    input logic        [    WordW-1:0] acc1_rdata_in,
    input logic                        rs_ready_in,
    input dpk_sym_t                    rs_sym0_in,
    input dpk_sym_t                    rs_sym1_in,
    input logic        [RandSampW-1:0] rand_in,
    input logic                        valid_in
);

  logic rst_ni;

  dpk_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  logic done, rs_ready, draw;
  dpk_acc_rd_req_t acc0_rd, acc1_rd;
  dpk_acc_wr_req_t acc0_wr, acc1_wr;
  dpk_sym_t sym0_out, sym1_out;

  dpk_rm u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .seq_rm_en_i    (en_in),
      .seq_rm_clear_i (clear_in),
      .seq_rm_start_i (start_in),
      .seq_rm_cmd_i   (cmd_in),
      .seq_all_param_i(param_in),
      .rm_seq_done_o  (done),
      .rm_acc0_rd_o   (acc0_rd),
      .rm_acc1_rd_o   (acc1_rd),
      .acc0_rm_rdata_i(acc0_rdata_in),
      .acc1_rm_rdata_i(acc1_rdata_in),
      .rm_acc0_wr_o   (acc0_wr),
      .rm_acc1_wr_o   (acc1_wr),
      .rm_rs_sym0_o   (sym0_out),
      .rm_rs_sym1_o   (sym1_out),
      .rs_rm_ready_i  (rs_ready_in),
      .rs_rm_sym0_i   (rs_sym0_in),
      .rs_rm_sym1_i   (rs_sym1_in),
      .rm_rs_ready_o  (rs_ready),
      .prng_rm_rand_i (rand_in),
      .prng_rm_valid_i(valid_in),
      .rm_prng_draw_o (draw)
  );

  // The decoder needs randomness in a cycle that would advance it while a gadget works on data
  // (rand_need, from the gated draw). A start reloads the decoder in any state, so it counts as a
  // restart here. A wait holds the codeword reader, the lane groups, every
  // pipeline stage from the conversion to the tournament, the transform control, the symbol count
  // and the valid lines of the gate.
  typedef struct packed {
    logic                         dec_busy;
    logic                         ld_run;
    logic [2:0]                   ld_byte;
    logic                         ld_half;
    logic [7:0]                   ld_copy;
    logic [7:0]                   ld_count;
    logic [AccAddrW-1:0]          ld_addr;
    logic                         tok_valid;
    logic                         tok_first;
    logic                         tok_last;
    logic [2:0]                   tok_byte;
    logic [Lanes-1:0]             lane0;
    logic [Lanes-1:0]             lane1;
    logic                         lane_valid;
    logic                         lane_first;
    logic                         lane_last;
    logic [Lanes-1:0][ArithW-1:0] arith0;
    logic [Lanes-1:0][ArithW-1:0] arith1;
    logic                         add_valid;
    logic                         add_first;
    logic                         add_last;
    dpk_rm_fht_state_e            fht_state;
    logic [2:0]                   fht_level;
    logic [IdxW-1:0]              fht_count;
    logic                         sum_full;
    logic                         fht_valid0;
    logic [ArithW-1:0]            fht_value0;
    logic [ArithW-1:0]            fht_value1;
    logic                         bool_valid;
    logic [ArithW-1:0]            bool0;
    logic [ArithW-1:0]            bool1;
    logic [IdxW:0]                lvl_valid;
    logic [IdxW:0][RecW-1:0]      lvl_rec0;
    logic [IdxW:0][RecW-1:0]      lvl_rec1;
    logic [7:0]                   sym_count;
    logic [ArithW-1:1]            a2b_line;
    logic [MagW-1:1]              abs_line;
  } frozen_t;

  typedef struct packed {
    logic       sym_valid;
    logic       sym_last;
    logic [7:0] sym0;
    logic [7:0] sym1;
  } result_t;

  logic need, stall, sym_take;
  frozen_t frozen;
  result_t result;

  assign need = en_in && !clear_in && !start_in && u_dut.dec_busy_q && u_dut.rand_need
      && !(u_dut.sym_valid_q && !rs_ready_in);
  assign stall = need && !valid_in;
  assign sym_take = sym0_out.valid && rs_ready_in;

  assign frozen = '{
          dec_busy: u_dut.dec_busy_q,
          ld_run: u_dut.ld_run_q,
          ld_byte: u_dut.ld_byte_q,
          ld_half: u_dut.ld_half_q,
          ld_copy: u_dut.ld_copy_q,
          ld_count: u_dut.ld_count_q,
          ld_addr: u_dut.ld_addr_q,
          tok_valid: u_dut.tok_valid_q,
          tok_first: u_dut.tok_first_q,
          tok_last: u_dut.tok_last_q,
          tok_byte: u_dut.tok_byte_q,
          lane0: u_dut.lane0_q,
          lane1: u_dut.lane1_q,
          lane_valid: u_dut.lane_valid_q,
          lane_first: u_dut.lane_first_q,
          lane_last: u_dut.lane_last_q,
          arith0: u_dut.arith0,
          arith1: u_dut.arith1,
          add_valid: u_dut.add_valid,
          add_first: u_dut.add_first,
          add_last: u_dut.add_last,
          fht_state: u_dut.fht_state_q,
          fht_level: u_dut.fht_level_q,
          fht_count: u_dut.fht_count_q,
          sum_full: u_dut.sum_full_q,
          fht_valid0: u_dut.fht_valid0,
          fht_value0: u_dut.fht_value0,
          fht_value1: u_dut.fht_value1,
          bool_valid: u_dut.bool_valid,
          bool0: u_dut.bool0,
          bool1: u_dut.bool1,
          lvl_valid: u_dut.lvl_valid,
          lvl_rec0: u_dut.lvl_rec0,
          lvl_rec1: u_dut.lvl_rec1,
          sym_count: u_dut.sym_count_q,
          a2b_line: u_dut.u_rand.a2b_line_q,
          abs_line: u_dut.u_rand.abs_line_q
      };
  assign result = '{
          sym_valid: u_dut.sym_valid_q,
          sym_last: u_dut.sym_last_q,
          sym0: u_dut.sym0_q,
          sym1: u_dut.sym1_q
      };

  // compare levels of the gate, each a pair flag and a valid line
  logic [IdxW-1:0] pair;
  logic [IdxW-1:0][MagW+1:1] line;

  for (genvar t = 0; t < IdxW; t++) begin : g_level
    assign pair[t] = u_dut.u_rand.g_level[t].pair_q;
    assign line[t] = u_dut.u_rand.g_level[t].line_q;
  end

  logic stall_q;

  dpk_fv_draw_rules #(
      .HeldW($bits(frozen_t))
  ) u_rules (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .draw_i   (draw),
      .valid_i  (valid_in),
      .allowed_i(en_in && !clear_in),
      .need_i   (need),
      .stall_i  (stall),
      .held_i   (frozen),
      .stall_q_o(stall_q)
  );

  // previous cycle
  logic sym_take_q, done_q, enc_done_q;
  result_t result_q;
  logic [IdxW-1:0] pair_q;
  logic [IdxW-1:0][MagW+1:1] line_q;

  always @(posedge clk_i) begin
    sym_take_q <= sym_take;
    done_q <= u_dut.done_q;
    enc_done_q <= u_dut.enc_done;
    result_q <= result;
    pair_q <= pair;
    line_q <= line;
  end

  always @(*) begin
    if (rst_ni) begin
      // a wait reads no codeword word, loads no symbol and ends no decode
      if (stall) begin
        assert (!acc0_rd.cs && !acc1_rd.cs);
        assert (!u_dut.sym_load && !u_dut.dec_end);
      end

      // The wait holds every register the draw would feed or advance. A symbol already offered
      // may still be taken, and only the encoder can raise done.
      if (stall_q) begin
        assert (pair == pair_q && line == line_q);
        assert (result == result_q || (sym_take_q && result == '0));
        assert (u_dut.done_q == done_q || enc_done_q);
      end

      // the decoder runs only in decode mode and stops with its last symbol
      if (u_dut.dec_busy_q) assert (u_dut.mode_q == RmDecode && !u_dut.sym_last_q);
    end
  end

  // an advancing cycle waits for an offer, and draws it when it comes
  always @(*) begin
    if (rst_ni) begin
      cover (stall);
      cover (stall_q && need && valid_in);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{done, rs_ready, acc0_wr, acc1_wr, sym1_out};

endmodule
