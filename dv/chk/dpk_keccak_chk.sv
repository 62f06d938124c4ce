module dpk_keccak_chk
  import dpk_pkg::*;
  import dpk_keccak_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 seq_keccak_en_i,
    input logic                                 seq_keccak_clear_i,
    input logic                                 seq_keccak_start_i,
    input logic                                 keccak_seq_done_o,
    input dpk_strm_t                            abs_strm0_i,
    input dpk_strm_t                            abs_strm1_i,
    input logic                                 keccak_abs_ready_o,
    input dpk_strm_t                            keccak_sqz_strm0_o,
    input dpk_strm_t                            keccak_sqz_strm1_o,
    input logic                                 sqz_ready_i,
    input logic                                 prng_keccak_valid_i,
    input logic                                 keccak_prng_draw_o,
    input logic                                 keccak_prng_want_o,
    input dpk_keccak_sponge_e                   sponge_q,
    input logic                                 public_q,
    input logic                                 sha3_q,
    input logic                                 rate72_q,
    input logic               [   ByteLenW-1:0] abs_left_q,
    input logic               [KeccakLaneW-1:0] acc0_q,
    input logic               [KeccakLaneW-1:0] acc1_q,
    input logic               [   LaneIdxW-1:0] lane_q,
    input logic               [     PhaseW-1:0] phase_q,
    input logic               [     RoundW-1:0] round_q,
    input dpk_strm_t                            sqz0_q,
    input dpk_strm_t                            sqz1_q,
    input logic               [KeccakLaneW-1:0] sqz_open_q,
    input dpk_keccak_state_t                    state0,
    input dpk_keccak_state_t                    state1
);

  localparam int unsigned StrmW = $bits(dpk_strm_t);
  localparam int unsigned ControlW = $bits(dpk_keccak_sponge_e) + LaneIdxW + PhaseW + RoundW + 2;

  logic enable, clear, restart, abs_fire, sqz_fire, chi_issue;
  logic rand_stall, abs_waiting, sqz_waiting;
  logic [2*StateW+PhaseW+RoundW-1:0] frozen;
  logic [2*StrmW+KeccakLaneW-1:0] results;
  logic [2*StrmW-1:0] absorbed, outputs;
  logic [2*StateW+3*KeccakLaneW+ControlW+2*StrmW-1:0] everything;

  assign enable = seq_keccak_en_i;
  assign clear = enable && seq_keccak_clear_i;
  assign restart = enable && (seq_keccak_clear_i || seq_keccak_start_i);
  assign abs_fire = abs_strm0_i.valid && keccak_abs_ready_o;
  assign sqz_fire = keccak_sqz_strm0_o.valid && sqz_ready_i;
  assign chi_issue = sponge_q == SpongePerm && phase_q != PhaseLinear;

  // grouped for the stability checks
  assign results = {sqz0_q, sqz1_q, sqz_open_q};
  assign absorbed = {abs_strm0_i, abs_strm1_i};
  assign outputs = {keccak_sqz_strm0_o, keccak_sqz_strm1_o};
  assign frozen = {state0, state1, phase_q, round_q};
  assign everything = {
    state0,
    state1,
    acc0_q,
    acc1_q,
    sponge_q,
    lane_q,
    phase_q,
    round_q,
    sha3_q,
    rate72_q,
    sqz0_q,
    sqz1_q,
    sqz_open_q
  };

  assign rand_stall = chi_issue && !prng_keccak_valid_i && !restart;
  assign abs_waiting = abs_strm0_i.valid && !keccak_abs_ready_o && !restart;
  assign sqz_waiting = sqz0_q.valid && !(enable && sqz_ready_i) && !restart;

  /* verilator lint_off SYNCASYNCNET */

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  // randomness port
  draw_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    keccak_prng_draw_o |-> prng_keccak_valid_i && enable);

  draw_issue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chi_issue && prng_keccak_valid_i && enable && !restart |-> keccak_prng_draw_o);

  // wants
  want_issue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    keccak_prng_want_o == (chi_issue && enable && !restart));

  draw_wanted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    keccak_prng_draw_o == (keccak_prng_want_o && prng_keccak_valid_i));

  // an unmet want draws the offer of the next cycle
  want_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    keccak_prng_want_o && !prng_keccak_valid_i |=> reset_seen_q || !enable || restart
                                                   || !prng_keccak_valid_i || keccak_prng_draw_o);

  rand_stall_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rand_stall |=> reset_seen_q || $stable(
      frozen
  ));

  // unit enable
  disabled_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable |=> reset_seen_q || $stable(
      everything
  ));

  disabled_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !enable |-> !keccak_abs_ready_o && !keccak_sqz_strm0_o.valid && !keccak_sqz_strm1_o.valid
             && !keccak_prng_draw_o && !keccak_seq_done_o);

  clear_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear |=> reset_seen_q || state0 == '0 && state1 == '0 && acc0_q == '0 && acc1_q == '0
           && sqz0_q == '0 && sqz1_q == '0 && sqz_open_q == '0 && sponge_q == SpongeIdle
           && !sha3_q && !rate72_q);

  // suffix and rate
  command_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !restart |=> reset_seen_q || $stable(
      {sha3_q, rate72_q}
  ));

  // lanes 9 to 16 belong to the capacity at the short rate
  lane_in_rate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_q < (rate72_q ? LaneIdxW'(Rate72Lanes) : LaneIdxW'(RateLanes)));

  // held bytes never outlive the absorb
  held_bytes_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sponge_q == SpongeSqueeze || sponge_q == SpongeDrain || sponge_q == SpongeIdle
    |-> acc0_q == '0 && acc1_q == '0);

  done_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keccak_seq_done_o |=> reset_seen_q || !keccak_seq_done_o);

  // absorb stream
  abs_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abs_strm0_i.valid == abs_strm1_i.valid);

  abs_framing_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abs_strm0_i.valid |-> abs_strm0_i.last == abs_strm1_i.last
                       && abs_strm0_i.strb == abs_strm1_i.strb);

  // a stop disables the sponge and the route in the same cycle, and the route withdraws its word
  abs_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abs_waiting |=> reset_seen_q
      || (!enable && !abs_strm0_i.valid && !abs_strm1_i.valid) || $stable(
      absorbed
  ));

  // full words, a low-contiguous strobe on the last, and never past the command's count
  abs_framing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abs_fire |-> abs_strm0_i.strb[0]
              && ((abs_strm0_i.strb & (abs_strm0_i.strb + 1'b1)) == '0)
              && (abs_strm0_i.last || abs_strm0_i.strb == '1));

  abs_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abs_fire |-> ByteLenW'(strb_count(
      abs_strm0_i.strb
  )) <= abs_left_q);

  // squeeze stream
  sqz_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sqz_waiting |=> reset_seen_q || $stable(
      results
  ));

  sqz_lockstep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    keccak_sqz_strm0_o.valid == keccak_sqz_strm1_o.valid
    && keccak_sqz_strm0_o.last == keccak_sqz_strm1_o.last
    && keccak_sqz_strm0_o.strb == keccak_sqz_strm1_o.strb);

  sqz_strb_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sqz_fire |-> keccak_sqz_strm0_o.strb[0]
              && ((keccak_sqz_strm0_o.strb & (keccak_sqz_strm0_o.strb + 1'b1)) == '0)
              && (keccak_sqz_strm0_o.last || keccak_sqz_strm0_o.strb == '1));

  sqz_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sqz_fire |-> !$isunknown(outputs));

  sqz_public_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    public_q |-> keccak_sqz_strm1_o.data == '0);

  // a public result lives in the opening register alone, a secret one never reaches it
  sqz_open_public_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) public_q |-> sqz0_q.data == '0);

  sqz_open_secret_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !public_q |-> sqz_open_q == '0);

  sqz_idle_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sqz0_q.valid |-> sqz0_q.data == '0 && sqz1_q.data == '0 && sqz_open_q == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_keccak dpk_keccak_chk u_keccak_chk (.*);
