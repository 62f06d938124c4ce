module tb_dpk_kg;

  import dpk_pkg::*;
  import dpk_tb_pkg::*;

  // clock, reset and alarm
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic alarm = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned cycle_budget = 200000;
  string test_name = "";
  string case_dir = "dv/tests/cases";
  int unsigned tb_errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_budget) $fatal(1, "watchdog: %s ran past %0d cycles", test_name, cycle_budget);
  end

  `include "dpk_tb_harness.svh"

  logic model_entropy_valid, script_entropy_valid;
  logic [63:0] model_entropy_data, script_entropy_data;

  dpk_tb_entropy u_entropy (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_o(model_entropy_valid),
    .ready_i(entropy_ready && !kg_script_on),
    .data_o (model_entropy_data)
  );

  // scripted entropy words, for jobs that need the same secrets under other masks
  logic [63:0] kg_script[$];
  bit kg_script_on = 1'b0;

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

  int unsigned reset_port_errors = 0;

  `include "dpk_tb_model.svh"
  `include "kg_util.svh"
  `include "kg_monitor.svh"
  `include "kg_zero.svh"
  `include "kg_scoreboard.svh"
  `include "kg_tests.svh"
  `include "kem_tests.svh"
  `include "kem_reject.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cases=%s", case_dir));
    u_entropy.cfg.seed = {$urandom, $urandom};
    // the scripted source takes over in reset, because a switch while the model offers a word
    // would withdraw that word without a handshake
    if (test_name == "kg_masks") kg_script_on = 1'b1;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "kg_basic": test_kg_basic(0);
      "kg_basic_hqc5": test_kg_basic(1);
      "kg_basic_hqc5w": test_kg_basic(2);
      "kg_layout": test_kg_layout();
      "kg_back_to_back": test_kg_back_to_back();
      "kg_backpressure": test_kg_backpressure();
      "kg_reseed": test_kg_reseed();
      "kg_bus_err": test_kg_bus_err(1'b0);
      "kg_bus_drain": test_kg_bus_err(1'b1);
      "kg_abort": test_kg_abort();
      "kg_alarm": test_kg_alarm();
      "kg_reset": test_kg_reset();
      "kg_masks": test_kg_masks();
      "kem_basic": test_kem_basic(0);
      "kem_basic_hqc5": test_kem_basic(1);
      "kem_basic_hqc5w": test_kem_basic(2);
      "kem_reject": test_kem_reject_twin("kg_param_hqc1");
      "kem_reject_hqc5": test_kem_reject_twin("kg_param_hqc5");
      "kem_cycles": test_kem_cycles();
      "kem_once": test_kem_once();
      "kem_layout": test_kem_layout();
      "kem_reads": test_kem_reads();
      "kem_hiding": test_kem_hiding();
      default: $fatal(1, "unknown test '%s'", test_name);
    endcase

    if (test_name.substr(0, 3) == "kem_") kem_finish();
    else kg_finish();
  end

endmodule
