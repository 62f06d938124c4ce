module dpk_seq_chk
  import dpk_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  input dpk_unit_vec_t seq_all_en_o,
  input dpk_unit_vec_t seq_all_start_o,
  input dpk_unit_vec_t seq_all_clear_o,
  input logic          seq_host_done_o,
  input logic          seq_host_ready_o,
  input logic          host_seq_start_i,
  input logic [3:0]    state_q,
  input logic          sweep_all_q
);

  // clear and sweep states of the sequencer
  logic zeroizing;
  assign zeroizing = (state_q == 4'd7) || (state_q == 4'd8) || (state_q == 4'd11);

  // one consumer of the sampling field at a time
  logic [3:0] samp_field_users;
  assign samp_field_users = {seq_all_en_o[UnitSamp], seq_all_en_o[UnitRm], seq_all_en_o[UnitRs],
                             seq_all_en_o[UnitCmp]};

  a_samp_field_one: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(samp_field_users));

  // starts and clears reach enabled units only
  a_start_enabled: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (seq_all_start_o & ~seq_all_en_o) == '0);
  a_clear_enabled: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (seq_all_clear_o & ~seq_all_en_o) == '0);

  // admission only when ready, and no unit runs while ready
  a_start_when_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_seq_start_i |-> seq_host_ready_o);
  a_idle_quiet: assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_host_ready_o |-> (seq_all_en_o == '0));
  a_done_not_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_host_done_o |-> !seq_host_ready_o);

  // zeroization at job end stays within the 1,100 cycles of the architecture's budget, and the
  // sweep of every ram after reset or alarm covers the 2,048 words of the ciphertext ram
  a_zeroize_budget: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(zeroizing) && !sweep_all_q |-> ##[1:1100] !zeroizing);
  a_zeroize_all_budget: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(zeroizing) && sweep_all_q |-> ##[1:2100] !zeroizing);

endmodule

bind dpk_seq dpk_seq_chk u_dpk_seq_chk (
  .*,
  .state_q(4'(state_q))
);
