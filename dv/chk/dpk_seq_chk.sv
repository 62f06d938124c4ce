module dpk_seq_chk
  import dpk_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input dpk_unit_vec_t                              seq_all_en_o,
    input dpk_unit_vec_t                              seq_all_start_o,
    input dpk_unit_vec_t                              seq_all_clear_o,
    input dpk_unit_vec_t                              seq_all_gate_o,
    input logic                                       seq_host_done_o,
    input logic                                       seq_host_ready_o,
    input logic                                       host_seq_start_i,
    input logic                                       seq_prng_reseed_o,
    input logic                                       seq_prng_boundary_o,
    input logic                        [         4:0] state_q,
    input logic                                       sweep_all_q,
    input logic                                       seq_dma_cmd_valid_o,
    input dpk_dma_cmd_t                               seq_dma_cmd_o,
    input dpk_desc_t                                  desc_q,
    input dpk_param_t                                 param_q,
    input dpk_seq_pkg::dpk_step_t                     step,
    input dpk_cmp_cmd_t                               seq_cmp_cmd_o,
    input dpk_keccak_cmd_t                            seq_keccak_cmd_o,
    input dpk_samp_cmd_t                              seq_samp_cmd_o,
    input dpk_seq_pkg::dpk_route_cfg_t                seq_route_cfg_o,
    input logic                        [MaxLanes-1:0] seq_mul_lane_gate_o,
    input logic                                       zeroed_q,
    input logic                                       stop_q,
    input logic                                       job_q
);

  // clear and sweep states of the sequencer, the unit clear of the in-program zeroization included
  logic zeroizing;
  assign zeroizing = (state_q == 5'd7) || (state_q == 5'd8) || (state_q == 5'd11)
      || (state_q == 5'd16);

  // one consumer of the sampling field at a time. The Reed-Muller and Reed-Solomon units run
  // together as one decoder or encoder, and the clear states only clear.
  logic [2:0] samp_field_users;
  assign samp_field_users = {
    seq_all_en_o[UnitSamp], seq_all_en_o[UnitRm] || seq_all_en_o[UnitRs], seq_all_en_o[UnitCmp]
  };

  a_samp_field_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !zeroizing |-> $onehot0(
      samp_field_users
  ));

  // decoder apart from keccak and mul
  a_rm_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !zeroizing |->
      !(seq_all_en_o[UnitRm] && (seq_all_en_o[UnitKeccak] || seq_all_en_o[UnitMul])));

  // an early reseed is taken only ahead of a multiplication, with the PRNG alone enabled
  a_early_before_mul :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == 5'd13) |-> step.en[UnitMul] && (seq_all_en_o == (dpk_unit_vec_t'(1) << UnitPrng)));
  // every enabled unit has its clock; the dma's gate adds its own hold term outside this unit
  a_gate_covers_en :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (seq_all_en_o & ~seq_all_gate_o & ~(dpk_unit_vec_t'(1) << UnitDma)) == '0);

  // A disabled prng has no clock and would drop a reseed request or boundary, which therefore come
  // only while it is enabled. The multiplier marks its chunk boundaries only while enabled itself,
  // and it is never enabled without the prng.
  a_prng_pulse_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_prng_reseed_o || seq_prng_boundary_o |-> seq_all_en_o[UnitPrng]);
  a_mul_with_prng :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_en_o[UnitMul] |-> seq_all_en_o[UnitPrng]);

  // starts and clears reach enabled units only
  a_start_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (seq_all_start_o & ~seq_all_en_o) == '0);
  a_clear_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (seq_all_clear_o & ~seq_all_en_o) == '0);

  // admission only when ready, and no unit runs while ready
  a_start_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_seq_start_i |-> seq_host_ready_o);
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_host_ready_o |-> (seq_all_en_o == '0));
  a_done_not_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_host_done_o |-> !seq_host_ready_o);

  // A zeroization at job end stays within the 1,100 cycles of the architecture's budget, and one
  // that sweeps every ram within the 2,100 cycles of the 2,048-word sweep. The kind is read in
  // every cycle rather than at the start, because an alarm seen in the clear turns the job-end
  // sweep into the full sweep. Once the sweep runs no alarm changes its kind.
  localparam int unsigned ZeroizeBudget = 1100;
  localparam int unsigned ZeroizeAllBudget = 2100;

  logic [11:0] zeroize_cycles_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) zeroize_cycles_q <= '0;
    else if (!zeroizing) zeroize_cycles_q <= '0;
    else if (zeroize_cycles_q != '1) zeroize_cycles_q <= zeroize_cycles_q + 1'b1;
  end

  a_zeroize_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    zeroizing && !sweep_all_q |-> 32'(zeroize_cycles_q) < ZeroizeBudget);
  a_zeroize_all_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    zeroizing && sweep_all_q |-> 32'(zeroize_cycles_q) < ZeroizeAllBudget);

  // every dma command of a job covers whole words inside its buffer, whose extent is its layout
  // size rounded up to whole words
  function automatic longint unsigned extent(input int unsigned bytes);
    return 8 * ((longint'(bytes) + 7) / 8);
  endfunction

  // an encapsulation reads its supplied m from the buffers at w3 and w4
  logic encaps;
  assign encaps = desc_q.opcode == OpEncaps;

  logic [AxiAddrW-1:0] buffer_base;
  longint unsigned buffer_bytes;
  always_comb begin
    unique case (step.dma_buf)
      dpk_seq_pkg::BufEk: begin
        buffer_base  = desc_q.ek_addr;
        buffer_bytes = extent(param_q.layout.ek_bytes);
      end
      dpk_seq_pkg::BufDk0: begin
        buffer_base  = desc_q.dk0_addr;
        buffer_bytes = encaps ? extent(param_q.k) : extent(param_q.layout.dk_bytes);
      end
      dpk_seq_pkg::BufDk1: begin
        buffer_base  = desc_q.dk1_addr;
        buffer_bytes = encaps ? extent(param_q.k) : extent(param_q.layout.dk_bytes);
      end
      dpk_seq_pkg::BufSupp: begin
        buffer_base  = desc_q.supp_addr;
        buffer_bytes = extent(param_q.layout.salt_bytes);
      end
      dpk_seq_pkg::BufCt: begin
        buffer_base  = desc_q.ct_addr;
        buffer_bytes = extent(param_q.layout.ct_bytes);
      end
      dpk_seq_pkg::BufKey0: begin
        buffer_base  = desc_q.key0_addr;
        buffer_bytes = 32;
      end
      default: begin
        buffer_base  = desc_q.key1_addr;
        buffer_bytes = 32;
      end
    endcase
  end

  a_dma_cmd_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o |-> (seq_dma_cmd_o.addr[2:0] == '0) && (seq_dma_cmd_o.bytes[2:0] == '0)
        && (seq_dma_cmd_o.bytes != '0));
  a_dma_cmd_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o |-> (seq_dma_cmd_o.addr >= buffer_base) &&
        (longint'(seq_dma_cmd_o.addr) - longint'(buffer_base) + longint'(seq_dma_cmd_o.bytes)
         <= buffer_bytes));

  // memory commands seen so far in the job
  logic admit, wrote_q, read_ek_q, read_share1_q;
  assign admit = host_seq_start_i && seq_host_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrote_q <= 1'b0;
      read_ek_q <= 1'b0;
      read_share1_q <= 1'b0;
    end else if (admit) begin
      wrote_q <= 1'b0;
      read_ek_q <= 1'b0;
      read_share1_q <= 1'b0;
    end else if (seq_dma_cmd_valid_o) begin
      if (seq_dma_cmd_o.write) wrote_q <= 1'b1;
      else if (step.dma_buf == dpk_seq_pkg::BufEk) read_ek_q <= 1'b1;
      else if (step.dma_buf == dpk_seq_pkg::BufDk1) read_share1_q <= 1'b1;
    end
  end

  // memory traffic of each operation. Encapsulation reads ek, and the supplied inputs of a
  // known-answer job before it, and writes the ciphertext and K. Decapsulation writes only K and
  // reads the ciphertext as one whole-buffer command.
  a_encaps_reads_ek :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o && encaps && !seq_dma_cmd_o.write
        |-> (step.dma_buf == dpk_seq_pkg::BufEk) || (desc_q.supplied && !read_ek_q
            && (step.dma_buf inside {dpk_seq_pkg::BufDk0, dpk_seq_pkg::BufDk1,
                                     dpk_seq_pkg::BufSupp})));
  a_encaps_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o && (desc_q.opcode == OpEncaps) && seq_dma_cmd_o.write
        |-> step.dma_buf inside {dpk_seq_pkg::BufCt, dpk_seq_pkg::BufKey0, dpk_seq_pkg::BufKey1});
  a_decaps_writes_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o && (desc_q.opcode == OpDecaps) && seq_dma_cmd_o.write
        |-> step.dma_buf inside {dpk_seq_pkg::BufKey0, dpk_seq_pkg::BufKey1});
  a_decaps_ct_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o && (desc_q.opcode == OpDecaps) && (step.dma_buf == dpk_seq_pkg::BufCt)
        |-> !seq_dma_cmd_o.write && (seq_dma_cmd_o.addr == desc_q.ct_addr)
            && (longint'(seq_dma_cmd_o.bytes) == extent(
      param_q.layout.ct_bytes
  )));

  // A decapsulation writes the key only once every ram and the scratch have been zeroized, and
  // takes it from dpk_cmp.
  a_decaps_writes_zeroed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o && (desc_q.opcode == OpDecaps) && seq_dma_cmd_o.write
        |-> zeroed_q && (seq_route_cfg_o.dma_wr_src == dpk_seq_pkg::SrcCmp));

  // a key generation reads only in a known-answer job, its dk fields before any output
  a_keygen_reads_supplied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o && (desc_q.opcode == OpKeygen) && !seq_dma_cmd_o.write
        |-> desc_q.supplied && !wrote_q
            && (step.dma_buf inside {dpk_seq_pkg::BufDk0, dpk_seq_pkg::BufDk1}));

  // secret share buffers are read share 0 first, each into its own domain, and the public
  // supplied buffer into share 0
  a_share_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o && !seq_dma_cmd_o.write && (step.dma_buf == dpk_seq_pkg::BufDk0)
        |-> !read_share1_q);
  a_share_domain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o && !seq_dma_cmd_o.write
        && (step.dma_buf inside {dpk_seq_pkg::BufDk0, dpk_seq_pkg::BufDk1, dpk_seq_pkg::BufSupp})
        |-> seq_dma_cmd_o.share == (step.dma_buf == dpk_seq_pkg::BufDk1));

  // every issued step is one that the job runs
  function automatic logic runs(input dpk_seq_pkg::dpk_job_cond_e cond);
    unique case (cond)
      dpk_seq_pkg::CondDrawn: return !desc_q.supplied;
      dpk_seq_pkg::CondDrawnSigma: return !desc_q.supplied && !param_q.conf.ks_std;
      dpk_seq_pkg::CondSupplied: return desc_q.supplied;
      dpk_seq_pkg::CondSuppliedSigma: return desc_q.supplied && !param_q.conf.ks_std;
      dpk_seq_pkg::CondKsStd: return param_q.conf.ks_std;
      default: return 1'b1;
    endcase
  endfunction

  a_step_runs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == 5'd3) |-> runs(
      step.job_cond
  ));

  // no entropy draw in a known-answer job, and only seed_KEM under the standard's key schedule
  a_supplied_no_draw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_start_o[UnitPrng] |-> !desc_q.supplied);
  a_std_draws_seed_kem :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_start_o[UnitPrng] && (desc_q.opcode == OpKeygen) && param_q.conf.ks_std
        |-> step.scratch_wr_base == SlotSeedKem);

  // every keccak command takes the padding and rate of its step's hash, and every sampler command
  // the job's sampling rules
  a_keccak_hash_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_start_o[UnitKeccak]
        |-> (seq_keccak_cmd_o.sha3 == param_q.conf.hash_sha3[step.keccak_dom])
            && (seq_keccak_cmd_o.rate72 == param_q.conf.hash_rate72[step.keccak_dom]));
  a_samp_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_start_o[UnitSamp]
        |-> (seq_samp_cmd_o.be == param_q.conf.fw_be)
            && (seq_samp_cmd_o.chunk == param_q.conf.fw_chunk)
            && (seq_samp_cmd_o.pad == param_q.conf.fwr_pad));

  // key shares go out only when the descriptor asks for them
  a_key_mem_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_cmd_valid_o && (step.dma_buf inside {dpk_seq_pkg::BufKey0, dpk_seq_pkg::BufKey1})
        |-> desc_q.key_mem);
  a_key_port_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_start_o[UnitCmp] && (seq_cmp_cmd_o.mode inside {CmpKeyOut, CmpKeyLoad})
        |-> desc_q.key_port);

  // the key port is driven only from the key-port step, and the key leaves dpk_cmp only in the
  // delivery steps, in decapsulation only after the in-program zeroization
  logic decaps, cmp_start;
  assign decaps = desc_q.opcode == OpDecaps;
  assign cmp_start = seq_all_start_o[UnitCmp] && seq_all_en_o[UnitCmp];

  a_key_port_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_start && (seq_cmp_cmd_o.mode inside {CmpKeyOut, CmpKeyLoad})
        |-> step.key_cond == dpk_seq_pkg::KeyToPort);
  a_key_out_zeroed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_start && (seq_cmp_cmd_o.mode == CmpKeyOut) |-> decaps && zeroed_q && step.after_zero);
  a_key_load_encaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_start && (seq_cmp_cmd_o.mode == CmpKeyLoad) |-> encaps);
  a_key_write_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_start && (seq_cmp_cmd_o.mode == CmpKeyWrite)
        |-> decaps && zeroed_q && desc_q.key_mem && (step.key_cond == dpk_seq_pkg::KeyToMem)
            && step.start[UnitDma] && (seq_route_cfg_o.dma_wr_src == dpk_seq_pkg::SrcCmp)
            && (seq_cmp_cmd_o.share == seq_route_cfg_o.dma_share)
            && (step.dma_buf == (seq_cmp_cmd_o.share ? dpk_seq_pkg::BufKey1
                                                     : dpk_seq_pkg::BufKey0)));

  // the keys of a decapsulation come from the squeeze, never from the scratch
  a_decaps_no_scratch_to_cmp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_q && decaps |-> !seq_route_cfg_o.scratch_to_cmp);
  a_keccak_to_cmp_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_route_cfg_o.keccak_to_cmp |-> seq_cmp_cmd_o.mode inside {CmpKeyBar, CmpKeyPrime});
  a_scratch_to_cmp_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_route_cfg_o.scratch_to_cmp |-> seq_cmp_cmd_o.mode == CmpKeyLoad);
  a_cmp_to_write_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_route_cfg_o.dma_wr_src == dpk_seq_pkg::SrcCmp |-> seq_cmp_cmd_o.mode == CmpKeyWrite);
  a_key_loads_decaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_start && (seq_cmp_cmd_o.mode inside {CmpKeyBar, CmpKeyPrime, CmpSelect, CmpKeyWrite})
        |-> decaps);

  // dpk_cmp is cleared in the first cycle of every job, and after its last command of the job
  a_cmp_clear_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit |=> seq_all_en_o[UnitCmp] && seq_all_clear_o[UnitCmp] && (state_q == 5'd10));

  logic cmp_used_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmp_used_q <= 1'b0;
    else if (seq_all_en_o[UnitCmp] && seq_all_clear_o[UnitCmp]) cmp_used_q <= 1'b0;
    else if (cmp_start) cmp_used_q <= 1'b1;
  end

  a_cmp_cleared_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_host_done_o |-> !cmp_used_q);
  a_decaps_program_clears_cmp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decaps && (state_q == 5'd5) && step.last && !stop_q |-> !cmp_used_q);

  // the in-program zeroization opens every gate and lane, and the sweep at the job end is left out
  // only after it has completed in a job that did not stop
  a_zero_gates_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == 5'd14) || (state_q == 5'd15) || (state_q == 5'd16)
        |-> (&seq_all_gate_o) && (&seq_mul_lane_gate_o));
  a_zeroed_decaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) zeroed_q |-> decaps);
  logic end_sweep_due_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) end_sweep_due_q <= 1'b1;
    else end_sweep_due_q <= !zeroed_q || stop_q || sweep_all_q;
  end

  a_sweep_left_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == 5'd7) ##1 (state_q == 5'd11) |-> !end_sweep_due_q);

endmodule

bind dpk_seq dpk_seq_chk u_dpk_seq_chk (
    .*,
    .state_q(5'(state_q)),
    .step   (step_q)
);

// zeroization before admission, the rule of the formal proof as concurrent properties
module dpk_seq_sweep_chk
  import dpk_pkg::*;
#(
    parameter int unsigned ZeroWords  = 1024,
    parameter int unsigned ResetWords = 2048
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      host_seq_start_i,
    input logic                                      seq_host_ready_o,
    input logic                                      seq_route_zero_o,
    input logic                                      seq_route_zero_all_o,
    input logic                        [CtAddrW-1:0] seq_route_zero_addr_o,
    input logic                                      seq_route_flush_o,
    input logic                                      seq_host_done_o,
    input logic                                      alarm_i,
    input logic                        [  CtAddrW:0] sweep_q,
    input logic                                      sweep_all_q,
    input logic                                      alarm_seen_q,
    input logic                                      job_q,
    input logic                                      zeroed_q,
    input logic                                      in_step,
    input logic                        [        4:0] state_q,
    input dpk_unit_vec_t                             seq_all_en_o,
    input dpk_unit_vec_t                             seq_all_clear_o,
    input dpk_seq_pkg::dpk_route_cfg_t               seq_route_cfg_o
);

  // a running step that could write a ram: a unit that writes the coefficient, dense or
  // accumulator rams, or a route select into the scratch, dense, ciphertext or accumulator rams
  localparam dpk_unit_vec_t WriterUnits = (dpk_unit_vec_t'(1) << UnitConv)
      | (dpk_unit_vec_t'(1) << UnitSamp) | (dpk_unit_vec_t'(1) << UnitMul)
      | (dpk_unit_vec_t'(1) << UnitRm) | (dpk_unit_vec_t'(1) << UnitRs);
  localparam logic [4:0] StateDrain = 5'd6;

  logic ram_write, route_writes;
  dpk_unit_vec_t unit_run;

  assign unit_run = seq_all_en_o & ~seq_all_clear_o;
  assign route_writes = (seq_route_cfg_o.scratch_src != dpk_seq_pkg::SrcNone)
      || seq_route_cfg_o.dense_from_samp || seq_route_cfg_o.dense_from_dma
      || seq_route_cfg_o.dense_from_ct || seq_route_cfg_o.ct_from_dma || seq_route_cfg_o.acc_xor;
  assign ram_write = in_step && !seq_route_zero_o
      && (((unit_run & WriterUnits) != '0) || (unit_run[UnitRoute] && route_writes));

  logic admit, first_q;
  logic [ ZeroWords-1:0] swept_q;
  logic [ResetWords-1:0] swept_all_q;

  assign admit = host_seq_start_i && seq_host_ready_o;

  // addresses zeroed since the last admission, and since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q <= '0;
      swept_all_q <= '0;
      first_q <= 1'b1;
    end else begin
      if (admit || ram_write) swept_q <= '0;
      else if (seq_route_zero_o && 32'(seq_route_zero_addr_o) < ZeroWords) begin
        swept_q[seq_route_zero_addr_o] <= 1'b1;
      end
      if (seq_route_zero_o && seq_route_zero_all_o && 32'(seq_route_zero_addr_o) < ResetWords) begin
        swept_all_q[seq_route_zero_addr_o] <= 1'b1;
      end
      if (admit) first_q <= 1'b0;
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  admit_after_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> (&swept_q) && (!first_q || (&swept_all_q)));

  sweep_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_route_zero_o |-> 32'(seq_route_zero_addr_o)
      < (seq_route_zero_all_o ? ResetWords : ZeroWords));

  /* verilator lint_on SYNCASYNCNET */

  // the sweep runs upwards from address zero, so every address below the current one is zeroed
  logic [ ZeroWords-1:0] below;
  logic [ResetWords-1:0] below_all;

  always_comb begin
    for (int a = 0; a < int'(ZeroWords); a++) below[a] = a < int'(seq_route_zero_addr_o);
    for (int a = 0; a < int'(ResetWords); a++) below_all[a] = a < int'(seq_route_zero_addr_o);
  end

  /* verilator lint_off SYNCASYNCNET */

  // a stop in the zeroization of a job leaves the count for the one drain cycle that follows
  sweep_counter_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (seq_route_zero_o || state_q == StateDrain)
      ? 32'(sweep_q) < (seq_route_zero_all_o ? ResetWords : ZeroWords) : sweep_q == '0);

  // once the zeroization of a job is over no step writes a ram until the next admission
  zeroed_stays_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) zeroed_q |-> (&swept_q) && !ram_write);

  sweep_upwards_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_route_zero_o |-> (swept_q & below) == below
      && (!seq_route_zero_all_o || (swept_all_q & below_all) == below_all)
      && (!first_q || seq_route_zero_all_o));

  swept_when_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(seq_route_flush_o || seq_host_done_o || seq_host_ready_o) || (&swept_q))
      && (!((seq_route_flush_o || seq_host_ready_o) && first_q) || (&swept_all_q)));

  first_job_after_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!job_q || !first_q) && (!first_q || !seq_host_done_o)
      && (!first_q || seq_host_ready_o || seq_route_flush_o || (alarm_i && !alarm_seen_q)
          || sweep_all_q));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_seq dpk_seq_sweep_chk #(
    .ZeroWords (ZeroWords),
    .ResetWords(ResetWords)
) u_dpk_seq_sweep_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .host_seq_start_i     (host_seq_start_i),
    .seq_host_ready_o     (seq_host_ready_o),
    .seq_route_zero_o     (seq_route_zero_o),
    .seq_route_zero_all_o (seq_route_zero_all_o),
    .seq_route_zero_addr_o(seq_route_zero_addr_o),
    .seq_route_flush_o    (seq_route_flush_o),
    .seq_host_done_o      (seq_host_done_o),
    .alarm_i              (alarm_i),
    .sweep_q              (sweep_q),
    .sweep_all_q          (sweep_all_q),
    .alarm_seen_q         (alarm_seen_q),
    .job_q                (job_q),
    .zeroed_q             (zeroed_q),
    .in_step              (in_step),
    .state_q              (5'(state_q)),
    .seq_all_en_o         (seq_all_en_o),
    .seq_all_clear_o      (seq_all_clear_o),
    .seq_route_cfg_o      (seq_route_cfg_o)
);

// the order of the key's way out of decapsulation, the rules of the formal proof as concurrent
// properties
module dpk_seq_key_chk
  import dpk_pkg::*;
#(
    parameter int unsigned ZeroWords = 1024
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      host_seq_start_i,
    input dpk_desc_t                                 host_seq_desc_i,
    input logic                                      seq_host_ready_o,
    input logic                                      seq_host_done_o,
    input dpk_unit_vec_t                             seq_all_en_o,
    input dpk_unit_vec_t                             seq_all_start_o,
    input dpk_unit_vec_t                             seq_all_clear_o,
    input dpk_cmp_cmd_t                              seq_cmp_cmd_o,
    input dpk_seq_pkg::dpk_route_cfg_t               seq_route_cfg_o,
    input logic                                      seq_route_zero_o,
    input logic                        [CtAddrW-1:0] seq_route_zero_addr_o,
    input logic                                      in_step,
    input logic                                      cmp_seq_key_ok_i,
    input logic                                      rom_load,
    input logic                                      step_load,
    input logic                                      seq_dma_cmd_valid_o,
    input dpk_dma_cmd_t                              seq_dma_cmd_o
);

  localparam dpk_unit_vec_t WriterUnits = (dpk_unit_vec_t'(1) << UnitConv)
      | (dpk_unit_vec_t'(1) << UnitSamp) | (dpk_unit_vec_t'(1) << UnitMul)
      | (dpk_unit_vec_t'(1) << UnitRm) | (dpk_unit_vec_t'(1) << UnitRs);

  logic admit, ram_write, route_writes;
  logic cmp_start, cmp_clear, dma_clear, route_clear, route_start, key_give, key_write;
  dpk_unit_vec_t unit_run;

  assign admit = host_seq_start_i && seq_host_ready_o;
  assign unit_run = seq_all_en_o & ~seq_all_clear_o;
  assign route_writes = (seq_route_cfg_o.scratch_src != dpk_seq_pkg::SrcNone)
      || seq_route_cfg_o.dense_from_samp || seq_route_cfg_o.dense_from_dma
      || seq_route_cfg_o.dense_from_ct || seq_route_cfg_o.ct_from_dma || seq_route_cfg_o.acc_xor;
  assign ram_write = in_step && !seq_route_zero_o
      && (((unit_run & WriterUnits) != '0) || (unit_run[UnitRoute] && route_writes));
  assign cmp_start = unit_run[UnitCmp] && seq_all_start_o[UnitCmp];
  assign cmp_clear = seq_all_en_o[UnitCmp] && seq_all_clear_o[UnitCmp];
  assign dma_clear = seq_all_en_o[UnitDma] && seq_all_clear_o[UnitDma];
  assign route_clear = seq_all_en_o[UnitRoute] && seq_all_clear_o[UnitRoute];
  assign route_start = unit_run[UnitRoute] && seq_all_start_o[UnitRoute];
  assign key_write = cmp_start && seq_cmp_cmd_o.mode == CmpKeyWrite;
  assign key_give = cmp_start && (seq_cmp_cmd_o.mode == CmpKeyWrite
      || seq_cmp_cmd_o.mode == CmpKeyOut);

  // since the admission: addresses zeroed after the last ram write, dpk_cmp cleared, the key
  // selected, and a key given out and not yet cleared from the units it passed through
  logic [ZeroWords-1:0] swept_q;
  logic decaps_q, in_job_q, cmp_cleared_q, selected_q, cmp_key_q, dma_key_q, route_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q       <= '0;
      decaps_q      <= 1'b0;
      in_job_q      <= 1'b0;
      cmp_cleared_q <= 1'b0;
      selected_q    <= 1'b0;
      cmp_key_q     <= 1'b0;
      dma_key_q     <= 1'b0;
      route_key_q   <= 1'b0;
    end else begin
      if (admit || ram_write) swept_q <= '0;
      else if (seq_route_zero_o && 32'(seq_route_zero_addr_o) < ZeroWords) begin
        swept_q[seq_route_zero_addr_o] <= 1'b1;
      end
      if (admit) begin
        decaps_q      <= host_seq_desc_i.opcode == OpDecaps;
        in_job_q      <= 1'b1;
        cmp_cleared_q <= 1'b0;
        selected_q    <= 1'b0;
      end else begin
        if (seq_host_done_o) in_job_q <= 1'b0;
        if (cmp_clear) cmp_cleared_q <= 1'b1;
        if (cmp_start && seq_cmp_cmd_o.mode == CmpSelect) selected_q <= 1'b1;
      end
      if (cmp_clear) cmp_key_q <= 1'b0;
      else if (key_give) cmp_key_q <= 1'b1;
      if (dma_clear) dma_key_q <= 1'b0;
      else if (key_write) dma_key_q <= 1'b1;
      if (route_clear) route_key_q <= 1'b0;
      else if (key_write) route_key_q <= 1'b1;
    end
  end

  // cmp_seq_key_ok_i as it stood when the coming step was read from the program, carried along
  // as that step starts
  logic ok_next_q, ok_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_next_q <= 1'b0;
      ok_step_q <= 1'b0;
    end else begin
      if (rom_load) ok_next_q <= cmp_seq_key_ok_i;
      if (step_load) ok_step_q <= ok_next_q;
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  key_steps_need_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_give || decaps_q && seq_dma_cmd_valid_o && seq_dma_cmd_o.key |-> ok_step_q);

  cmp_cleared_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_start |-> in_job_q && cmp_cleared_q);

  key_after_select_and_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_give |-> decaps_q && selected_q && (&swept_q));

  decaps_no_scratch_key_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decaps_q && (cmp_start || route_start) |-> !seq_route_cfg_o.scratch_to_cmp
      && (!cmp_start || seq_cmp_cmd_o.mode != CmpKeyLoad));

  key_holders_cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_host_done_o |-> !cmp_key_q && !dma_key_q && !route_key_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_seq dpk_seq_key_chk #(
    .ZeroWords(ZeroWords)
) u_dpk_seq_key_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .host_seq_start_i     (host_seq_start_i),
    .host_seq_desc_i      (host_seq_desc_i),
    .seq_host_ready_o     (seq_host_ready_o),
    .seq_host_done_o      (seq_host_done_o),
    .seq_all_en_o         (seq_all_en_o),
    .seq_all_start_o      (seq_all_start_o),
    .seq_all_clear_o      (seq_all_clear_o),
    .seq_cmp_cmd_o        (seq_cmp_cmd_o),
    .seq_route_cfg_o      (seq_route_cfg_o),
    .seq_route_zero_o     (seq_route_zero_o),
    .seq_route_zero_addr_o(seq_route_zero_addr_o),
    .in_step              (in_step),
    .cmp_seq_key_ok_i     (cmp_seq_key_ok_i),
    .rom_load             (rom_load),
    .step_load            (step_load),
    .seq_dma_cmd_valid_o  (seq_dma_cmd_valid_o),
    .seq_dma_cmd_o        (seq_dma_cmd_o)
);
