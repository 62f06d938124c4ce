module tb_dpk_top;

  import dpk_pkg::*;
  import dpk_tb_pkg::*;

  // clock, reset and alarm
  logic clk = 1'b0;
  logic rst_n;
  logic alarm = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned cycle_budget = 200000;
  string test_name = "";
  bit test_ready = 1'b0;
  bit test_matched = 1'b0;
  string case_dir = "dv/tests/cases";
  int unsigned tb_errors = 0;
  int unsigned jobs_checked = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_budget) $fatal(1, "watchdog: %s ran past %0d cycles", test_name, cycle_budget);
  end

  // the reset process owns rst_n, tests request pulses through reset_at and reset_len, or hold
  // it with reset_enter and reset_leave where they act inside the reset
  longint unsigned reset_at = 0;
  int unsigned reset_len = 8;
  int unsigned reset_count = 0;
  bit reset_held = 1'b0;

  // rst_n falls at 1 ns rather than at time zero, so that the asynchronous resets see a falling
  // edge in two-state simulation as well
  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    forever begin
      @(negedge clk);
      if (reset_held) continue;
      if (!rst_n && reset_len != 0) reset_len--;
      if (!rst_n && reset_len == 0) begin
        rst_n = 1'b1;
        reset_count++;
      end else if (rst_n && reset_at != 0 && cycle >= reset_at) begin
        reset_at = 0;
        #2;
        rst_n = 1'b0;
      end
    end
  end

  task automatic reset_enter();
    reset_held = 1'b1;
    @(negedge clk);
    #2;
    rst_n = 1'b0;
  endtask

  task automatic reset_leave();
    rst_n = 1'b1;
    reset_count++;
    reset_held = 1'b0;
  endtask

  `include "dpk_tb_harness.svh"

  // scripted entropy words, for jobs that need the same secrets under other masks
  logic [63:0] kg_script[$];
  bit kg_script_on = 1'b0;

  logic model_entropy_valid, script_entropy_valid;
  logic [63:0] model_entropy_data, script_entropy_data;

  dpk_tb_entropy u_entropy (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_o(model_entropy_valid),
    .ready_i(entropy_ready && !kg_script_on),
    .data_o (model_entropy_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      script_entropy_valid <= 1'b0;
      script_entropy_data <= '0;
    end else begin
      if (script_entropy_valid && entropy_ready) void'(kg_script.pop_front());
      script_entropy_valid <= kg_script_on && kg_script.size() != 0;
      script_entropy_data <= (kg_script_on && kg_script.size() != 0) ? kg_script[0] : '0;
    end
  end

  assign entropy_valid = kg_script_on ? script_entropy_valid : model_entropy_valid;
  assign entropy_data = kg_script_on ? script_entropy_data : model_entropy_data;

  dpk_tb_key_sink u_key (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(key_valid),
    .ready_o(key_ready),
    .data_i (key_data),
    .ctx_i  (key_ctx),
    .share_i(key_share)
  );

  // no port accepts or offers a transfer in reset and for the two rising edges after rst_ni rises
  int unsigned reset_port_errors = 0;
  int unsigned since_release = 0;

  always @(posedge clk) begin
    if (!rst_n) since_release <= 0;
    else if (since_release < 3) since_release <= since_release + 1;
    if ((!rst_n || since_release < 2) && cycle > 2
        && (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid
            || m_axi_rready || m_axi_bready || entropy_ready || m_axi_awvalid || m_axi_wvalid
            || m_axi_arvalid || key_valid || irq)) begin
      reset_port_errors++;
      $error("port active %s reset (cycle %0d)", rst_n ? "in the release of" : "in", cycle);
    end
  end

  `include "dpk_tb_model.svh"
  `include "dpk_tb_util.svh"
  `include "dpk_tb_scoreboard.svh"
  // the shell tests read internal signals, so a netlist build leaves them out
`ifndef DPK_NETLIST
  `include "tests/top_regs.svh"
  `include "tests/top_errors.svh"
  `include "tests/top_control.svh"
  `include "tests/top_rings.svh"
  `include "tests/top_reset.svh"
  `include "tests/top_keygen.svh"
  `include "tests/top_encaps.svh"
  `include "tests/top_layout.svh"
  `include "tests/top_mul.svh"
  `include "tests/top_ctx.svh"
  `include "tests/top_keyport.svh"
  `include "tests/top_power.svh"
  `include "tests/top_reset_ports.svh"
  `include "tests/top_secret.svh"
  `include "tests/top_steps.svh"
  `include "tests/top_abort_offsets.svh"
  `include "tests/top_mul_offsets.svh"
  `include "tests/top_align_stop.svh"
  `include "tests/top_kat.svh"
`endif
  `include "dpk_tb_monitor.svh"
  `include "dpk_tb_zero.svh"
  `include "kg_tests.svh"
  `include "kem_tests.svh"
  `include "kem_reject.svh"
  `include "tests/top_kem_split.svh"
`ifndef DPK_NETLIST
  `include "fault/top_fault.svh"
  `include "tests/top_keysafe.svh"
`endif
  `include "tests/top_plan_a.svh"
  `include "tests/top_plan_b.svh"
  `include "tests/top_alarm_edges.svh"
  `include "tests/top_weight_one.svh"
  `include "tests/top_alarm_clear.svh"
  `include "kem_interop.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cases=%s", case_dir));
    // the key generation and KEM tests check zeroization at each record write themselves, and
    // their scripted entropy source takes over in reset, because a switch while the model offers
    // a word would withdraw that word without a handshake
    if (test_name.substr(0, 2) == "kg_" || test_name.substr(0, 3) == "kem_") begin
      u_entropy.cfg.seed = {$urandom, $urandom};
      zeroize_on_cpl = 1'b0;
    end
    if (test_name == "kg_masks") kg_script_on = 1'b1;
    // Every job of the single-class rejection test runs on scripted words after a reset, so the
    // script, empty until then, is on from the start. In Verilator a model word on offer at that
    // reset trips the entropy port's stability assertion, which the simulator passes.
    if (test_name == "kem_reject_one") kg_script_on = 1'b1;
    wait (reset_count == 1);
    repeat (2) @(posedge clk);

`ifdef VERILATOR
    test_ready = 1'b1;
    repeat (2) @(posedge clk);
    if (!test_matched) $fatal(1, "unknown test '%s'", test_name);
  end

  // Each test runs in a process of its own in Verilator: one process that holds every test makes
  // a single C++ function of some 900,000 lines, which the compiler does not finish. Only the
  // tests listed with DPK_TEST are built there, to hold the compile time down.
`define DPK_SIM_TEST(NAME, CALL)
`define DPK_TEST(NAME, CALL) \
  initial begin \
    wait (test_ready); \
    if (test_name == NAME) begin \
      test_matched = 1'b1; \
      CALL; \
      test_end(); \
    end \
  end
  `include "dpk_tb_tests.svh"
`elsif DPK_NETLIST
    case (test_name)
      "kem_basic": test_kem_basic(0);
      default: $fatal(1, "test '%s' does not run on a netlist", test_name);
    endcase
    test_end();
  end
`else
`define DPK_TEST(NAME, CALL) NAME: CALL;
`define DPK_SIM_TEST(NAME, CALL) NAME: CALL;
    case (test_name)
      `include "dpk_tb_tests.svh"
      default: $fatal(1, "unknown test '%s'", test_name);
    endcase
    test_end();
  end
`endif
`undef DPK_TEST
`undef DPK_SIM_TEST

  task automatic test_end();
    if (test_name.substr(0, 3) == "kem_") kem_finish();
    else if (test_name.substr(0, 2) == "kg_") kg_finish();
    else finish_test();
  endtask

endmodule
