module dpk_cov_keysafe (
    input logic              clk_i,
    input logic        [5:0] step,
    input int unsigned       state,
    input logic              cmp_en,
    input logic              word_taken,
    input logic              key_word0,
    input logic              key_word1,
    input logic              key_give,
    input logic              key_share,
    input logic              cmp_clear,
    input logic              stop,
    input logic              stop_alarm,
    input logic        [5:0] stop_step,
    input logic              stop_held,
    input logic              record_key
);

  localparam logic [5:0] StepVPassA = 6'd28;
  localparam logic [5:0] StepVPassB = 6'd29;
  localparam logic [5:0] StepUPassA = 6'd32;
  localparam logic [5:0] StepUPassB = 6'd33;
  localparam logic [5:0] StepSelect = 6'd34;
  localparam logic [5:0] StepZeroize = 6'd35;
  localparam logic [5:0] StepKeyWrite0 = 6'd36;
  localparam logic [5:0] StepKeyWrite1 = 6'd37;
  localparam logic [5:0] StepKeyPort = 6'd38;
  localparam logic [5:0] StepClear = 6'd39;
  localparam int unsigned StateIssue = 3;
  localparam int unsigned StateNext = 5;
  localparam int unsigned StateZero = 14;

  logic abort_in, alarm_in;

  assign abort_in = stop && !stop_alarm;
  assign alarm_in = stop && stop_alarm;

  // decapsulation steps at work
  cov_v_pass_a :
  cover property (@(posedge clk_i) step == StepVPassA && word_taken);
  cov_v_pass_b :
  cover property (@(posedge clk_i) step == StepVPassB && word_taken);
  cov_u_pass_a :
  cover property (@(posedge clk_i) step == StepUPassA && word_taken);
  cov_u_pass_b :
  cover property (@(posedge clk_i) step == StepUPassB && word_taken);
  cov_select :
  cover property (@(posedge clk_i) step == StepSelect && cmp_en && state == StateNext);
  cov_zeroize :
  cover property (@(posedge clk_i) step == StepZeroize && state == StateZero);
  cov_key_write_share0 :
  cover property (@(posedge clk_i) step == StepKeyWrite0 && key_word0);
  cov_key_write_share1 :
  cover property (@(posedge clk_i) step == StepKeyWrite1 && key_word1);
  cov_key_port_share0 :
  cover property (@(posedge clk_i) step == StepKeyPort && key_give && !key_share);
  cov_key_port_share1 :
  cover property (@(posedge clk_i) step == StepKeyPort && key_give && key_share);
  cov_final_clear :
  cover property (@(posedge clk_i) step == StepClear && state == StateIssue && cmp_clear);

  // an abort and an alarm reaching the sequencer in each of them
  cov_abort_in_v_pass_a :
  cover property (@(posedge clk_i) abort_in && stop_step == StepVPassA);
  cov_abort_in_v_pass_b :
  cover property (@(posedge clk_i) abort_in && stop_step == StepVPassB);
  cov_abort_in_u_pass_a :
  cover property (@(posedge clk_i) abort_in && stop_step == StepUPassA);
  cov_abort_in_u_pass_b :
  cover property (@(posedge clk_i) abort_in && stop_step == StepUPassB);
  cov_abort_in_select :
  cover property (@(posedge clk_i) abort_in && stop_step == StepSelect);
  cov_abort_in_zeroize :
  cover property (@(posedge clk_i) abort_in && stop_step == StepZeroize);
  cov_abort_in_key_write_share0 :
  cover property (@(posedge clk_i) abort_in && stop_step == StepKeyWrite0);
  cov_abort_in_key_write_share1 :
  cover property (@(posedge clk_i) abort_in && stop_step == StepKeyWrite1);
  cov_abort_in_key_port :
  cover property (@(posedge clk_i) abort_in && stop_step == StepKeyPort);
  cov_abort_in_final_clear :
  cover property (@(posedge clk_i) abort_in && stop_step == StepClear);
  cov_alarm_in_v_pass_a :
  cover property (@(posedge clk_i) alarm_in && stop_step == StepVPassA);
  cov_alarm_in_v_pass_b :
  cover property (@(posedge clk_i) alarm_in && stop_step == StepVPassB);
  cov_alarm_in_u_pass_a :
  cover property (@(posedge clk_i) alarm_in && stop_step == StepUPassA);
  cov_alarm_in_u_pass_b :
  cover property (@(posedge clk_i) alarm_in && stop_step == StepUPassB);
  cov_alarm_in_select :
  cover property (@(posedge clk_i) alarm_in && stop_step == StepSelect);
  cov_alarm_in_zeroize :
  cover property (@(posedge clk_i) alarm_in && stop_step == StepZeroize);
  cov_alarm_in_key_write_share0 :
  cover property (@(posedge clk_i) alarm_in && stop_step == StepKeyWrite0);
  cov_alarm_in_key_write_share1 :
  cover property (@(posedge clk_i) alarm_in && stop_step == StepKeyWrite1);
  cov_alarm_in_key_port :
  cover property (@(posedge clk_i) alarm_in && stop_step == StepKeyPort);
  cov_alarm_in_final_clear :
  cover property (@(posedge clk_i) alarm_in && stop_step == StepClear);

  // a stop in each compare pass while a word waits on a compare input
  cov_stop_held_v_pass_a :
  cover property (@(posedge clk_i) stop && stop_held && stop_step == StepVPassA);
  cov_stop_held_v_pass_b :
  cover property (@(posedge clk_i) stop && stop_held && stop_step == StepVPassB);
  cov_stop_held_u_pass_a :
  cover property (@(posedge clk_i) stop && stop_held && stop_step == StepUPassA);
  cov_stop_held_u_pass_b :
  cover property (@(posedge clk_i) stop && stop_held && stop_step == StepUPassB);

  // A record whose key delivery fell short of the descriptor comes only from a faulted job, which
  // runs with the assertions off, and in Verilator that switches off every cover property as well.
  // A covergroup is left alone by the assertion controls.
  covergroup cg_key_record @(posedge clk_i);
    record: coverpoint record_key {
      bins key = {1'b1};
    }
  endgroup

  cg_key_record u_cg_key_record = new();

endmodule

bind tb_dpk_top dpk_cov_keysafe u_cov_keysafe (
    .clk_i     (clk),
    .step      (ks_step),
    .state     (ks_state),
    .cmp_en    (ks_cmp_en),
    .word_taken(ks_word_taken),
    .key_word0 (ks_key_word0),
    .key_word1 (ks_key_word1),
    .key_give  (key_valid && key_ready),
    .key_share (key_share),
    .cmp_clear (ks_cmp_clear),
    .stop      (ks_stop_pulse),
    .stop_alarm(ks_stop_cause_alarm),
    .stop_step (ks_stop_at),
    .stop_held (ks_stop_word_held),
    .record_key(ks_record_key)
);
