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
  string case_dir = "dv/tests/cases";
  int unsigned tb_errors = 0;
  int unsigned jobs_checked = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_budget) $fatal(1, "watchdog: %s ran past %0d cycles", test_name, cycle_budget);
  end

  // the reset process owns rst_n, tests request pulses through reset_at and reset_len
  longint unsigned reset_at = 0;
  int unsigned reset_len = 8;
  int unsigned reset_count = 0;

  initial begin
    rst_n = 1'b0;
    forever begin
      @(negedge clk);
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

  `include "dpk_tb_harness.svh"

  dpk_tb_entropy u_entropy (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_o(entropy_valid),
    .ready_i(entropy_ready),
    .data_o (entropy_data)
  );

  dpk_tb_key_sink u_key (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(key_valid),
    .ready_o(key_ready),
    .data_i (key_data),
    .ctx_i  (key_ctx),
    .share_i(key_share)
  );

  // ports that must be quiet while in reset
  int unsigned reset_port_errors = 0;
  int unsigned since_release = 0;

  // the block leaves reset two rising edges after rst_ni rises
  always @(posedge clk) begin
    if (!rst_n) since_release <= 0;
    else if (since_release < 3) since_release <= since_release + 1;
    if ((!rst_n || since_release < 2) && cycle > 2
        && (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid
            || m_axi_rready || m_axi_bready || irq)) begin
      reset_port_errors++;
      $error("port ready or valid, or irq_o, high while in reset");
    end
  end

  `include "dpk_tb_model.svh"
  `include "dpk_tb_util.svh"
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

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cases=%s", case_dir));
    wait (reset_count == 1);
    repeat (2) @(posedge clk);

    case (test_name)
      "top_regs": test_regs();
      "top_desc_err": test_desc_err();
      "top_param_err": test_param_err();
      "top_window": test_window();
      "top_ring_fault": test_ring_fault();
      "top_bus_err": test_bus_err();
      "top_abort": test_abort_idle();
      "top_abort_run": test_abort_run();
      "top_alarm": test_alarm_idle();
      "top_alarm_run": test_alarm_run();
      "top_rr": test_round_robin();
      "top_rings": test_rings();
      "top_cpl_full": test_cpl_full();
      "top_reset": test_reset();
      "top_idle": test_idle();
      "top_keygen": test_keygen();
      "top_entropy": test_entropy();
      "top_keygen_equiv": test_keygen_equiv(1'b0);
      "top_keygen_hiding": test_keygen_equiv(1'b1);
      "top_bus_job": test_bus_job();
      "top_snapshot": test_snapshot();
      "top_encaps": test_encaps();
      "top_alarm_record": test_alarm_record(1'b0);
      "top_alarm_response": test_alarm_record(1'b1);
      "top_param_layout": test_param_layout();
      "top_mul_lanes": test_mul_lanes(1'b0);
      "top_mul_lanes_hiding": test_mul_lanes(1'b1);
      "top_mul_latency": test_mul_latency(MulResetReseedLimit);
      "top_mul_latency_noreseed": test_mul_latency(0);
      "top_mul_sweep": test_mul_sweep(1'b0);
      "top_mul_sweep_hqc5w": test_mul_sweep(1'b1);
      "top_mul_stall": test_mul_stall(1'b0);
      "top_mul_stall_hiding": test_mul_stall(1'b1);
      "top_mul_param": test_mul_param();
      "top_ctx_mix": test_ctx_mix();
      "top_ctx_abort_steps": test_ctx_abort_steps();
      "top_keyport": test_keyport();
      "top_keyport_stop": test_keyport_stop();
      "top_power": test_power();
      "top_power_steps": test_power_steps();
      "top_reset_ports": test_reset_ports();
      "top_secret_word": test_secret_word();
      "top_decaps_steps": test_decaps_steps();
      default: $fatal(1, "unknown test '%s'", test_name);
    endcase

    finish_test();
  end

endmodule
