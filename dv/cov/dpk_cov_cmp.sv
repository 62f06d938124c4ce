module dpk_cov_cmp
  import dpk_cmp_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        key_valid_o,
    input logic                        key_ready_i,
    input logic                        key_share_o,
    input dpk_cmp_state_e              state_q,
    input logic           [PhaseW-1:0] phase_q,
    input logic                        share_q,
    input logic                        init_a,
    input logic                        init_b,
    input logic                        take_a,
    input logic                        take_b,
    input logic                        keccak_take,
    input logic                        bar_load,
    input logic                        prime_load,
    input logic                        sel_adv,
    input logic                        loads_bad,
    input logic                        res_a0,
    input logic                        res_a1,
    input logic                        res_b0,
    input logic                        res_b1,
    input logic                        wr_take,
    input logic                        scratch_take,
    input logic                        key_word_last,
    input logic                        counts_ok_a,
    input logic                        counts_ok_b
);

  logic sel_first, sel_end, equal_a, equal_b;

  // the recombined results serve the cover points only
  assign sel_first = sel_adv && (phase_q == '0);
  assign sel_end   = (state_q == StSelEnd);
  assign equal_a   = res_a0 ^ res_a1;
  assign equal_b   = res_b0 ^ res_b1;

  // the consumer holds off a beat of each share
  cov_key_stall_share0 :
  cover property (@(posedge clk_i) rst_ni && key_valid_o && !key_ready_i && !key_share_o);
  cov_key_stall_share1 :
  cover property (@(posedge clk_i) rst_ni && key_valid_o && !key_ready_i && key_share_o);

  // each pass's init and compared words
  cov_init_a :
  cover property (@(posedge clk_i) rst_ni && init_a);
  cov_init_b :
  cover property (@(posedge clk_i) rst_ni && init_b);
  cov_words_a :
  cover property (@(posedge clk_i) rst_ni && take_a);
  cov_words_b :
  cover property (@(posedge clk_i) rst_ni && take_b);

  // key loads, and a load refused because the register was loaded before
  cov_load_bar :
  cover property (@(posedge clk_i) rst_ni && bar_load);
  cov_load_prime :
  cover property (@(posedge clk_i) rst_ni && prime_load);
  cov_load_refused :
  cover property (@(posedge clk_i) rst_ni && keccak_take && !bar_load && !prime_load);

  // a select with a pass whose counts differ from the expected ones
  cov_count_mismatch_a :
  cover property (@(posedge clk_i) rst_ni && sel_first && !counts_ok_a);
  cov_count_mismatch_b :
  cover property (@(posedge clk_i) rst_ni && sel_first && !counts_ok_b);

  // each outcome of the select
  cov_select_prime :
  cover property (@(posedge clk_i) rst_ni && sel_end && equal_a && equal_b && !loads_bad);
  cov_select_bar :
  cover property (@(posedge clk_i) rst_ni && sel_end && !equal_a && !equal_b && !loads_bad);
  cov_select_one_equal :
  cover property (@(posedge clk_i) rst_ni && sel_end && (equal_a != equal_b) && !loads_bad);
  cov_select_loads_bad :
  cover property (@(posedge clk_i) rst_ni && sel_end && loads_bad);

  // key writes of each share and the key load
  cov_key_write_share0 :
  cover property (@(posedge clk_i) rst_ni && wr_take && !share_q && key_word_last);
  cov_key_write_share1 :
  cover property (@(posedge clk_i) rst_ni && wr_take && share_q && key_word_last);
  cov_key_load :
  cover property (@(posedge clk_i) rst_ni && scratch_take && key_word_last);

endmodule

bind dpk_cmp dpk_cov_cmp u_cov_cmp (
    .*,
    .counts_ok_a(u_pass_a.counts_ok),
    .counts_ok_b(u_pass_b.counts_ok)
);
