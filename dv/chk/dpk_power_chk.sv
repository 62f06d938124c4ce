module dpk_power_chk
  import dpk_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             alarm,
    input logic             host_seq_start,
    input dpk_desc_t        host_seq_desc,
    input logic             seq_host_ready,
    input logic             seq_host_done,
    input logic             seq_route_zero,
    input logic             seq_route_flush,
    input logic             seq_route_zero_all,
    input dpk_unit_vec_t    seq_all_unit_en,
    input logic             ram_any_cs,
    input dpk_dense_req_t   dense_req       [MaxLanes],
    input dpk_coef_req_t    coef0_req,
    input dpk_coef_req_t    coef1_req,
    input dpk_acc_rd_req_t  acc0_rd,
    input dpk_acc_rd_req_t  acc1_rd,
    input dpk_acc_wr_req_t  acc0_wr,
    input dpk_acc_wr_req_t  acc1_wr,
    input dpk_scratch_req_t scratch0_req,
    input dpk_scratch_req_t scratch1_req,
    input dpk_ct_req_t      ct_req,
    input logic             keccak_prng_draw,
    input logic             samp_prng_draw,
    input logic             mul_prng_draw,
    input logic             rm_prng_draw,
    input logic             rs_prng_draw,
    input logic             cmp_prng_draw,
    input logic             entropy_ready_o,
    input logic             key_valid_o,
    input dpk_unit_vec_t    unit_clk,
    input logic             lane_clk        [MaxLanes]
);

  // selected rams, one bit per ram group
  typedef enum int unsigned {
    RamDense0  = 0,
    RamDense1  = 1,
    RamDense2  = 2,
    RamDense3  = 3,
    RamCoef    = 4,
    RamAcc     = 5,
    RamScratch = 6,
    RamCt      = 7
  } ram_e;
  localparam int unsigned NumRams = 8;
  localparam int unsigned NoRam = NumRams;
  typedef logic [NumRams-1:0] ram_vec_t;

  // one row of the step table: units enabled and rams it may select
  typedef struct {
    string         name;
    dpk_unit_vec_t unit_set;
    ram_vec_t      ram_set;
    bit            after_alarm;
  } step_t;

  function automatic dpk_unit_vec_t units_of(input int unsigned list[$]);
    dpk_unit_vec_t v;
    v = '0;
    foreach (list[i]) v[list[i]] = 1'b1;
    return v;
  endfunction

  function automatic ram_vec_t rams_of(input int unsigned list[$], input int unsigned lanes);
    ram_vec_t v;
    v = '0;
    foreach (list[i]) begin
      if (list[i] == NoRam) continue;
      if (list[i] == RamDense0) for (int unsigned l = 0; l < lanes; l++) v[RamDense0+l] = 1'b1;
      else v[list[i]] = 1'b1;
    end
    return v;
  endfunction

  ram_vec_t ram_cs;
  always_comb begin
    ram_cs = '0;
    for (int unsigned l = 0; l < MaxLanes; l++) ram_cs[RamDense0+l] = dense_req[l].cs;
    ram_cs[RamCoef] = coef0_req.cs || coef1_req.cs;
    ram_cs[RamAcc] = acc0_rd.cs || acc1_rd.cs || acc0_wr.cs || acc1_wr.cs;
    ram_cs[RamScratch] = scratch0_req.cs || scratch1_req.cs;
    ram_cs[RamCt] = ct_req.cs;
  end

  // step tables of the specification, section Power and observability
  step_t table_q[$];
  bit check;
  bit check_steps;
  bit trace;
  bit job_q;
  bit alarm_job_q;
  int unsigned lanes_q;
  int unsigned errors = 0;
  int unsigned job_cycles = 0;
  int unsigned idle_cycles = 0;

  function automatic void fail(input string what);
    errors++;
    $error("power: %s", what);
  endfunction

  function automatic void add_step(input string name, input int unsigned unit_list[$],
                                   input int unsigned ram_list[$], input int unsigned lanes);
    table_q.push_back('{name, units_of(unit_list), rams_of(ram_list, lanes), 1'b0});
  endfunction

  // a row that only a job in which the alarm was seen may take
  function automatic void add_alarm_step(input string name, input int unsigned unit_list[$],
                                         input int unsigned ram_list[$], input int unsigned lanes);
    table_q.push_back('{name, units_of(unit_list), rams_of(ram_list, lanes), 1'b1});
  endfunction

  function automatic void build_table(input int unsigned opcode, input int unsigned lanes);
    int unsigned every_unit[$];
    every_unit = '{
        UnitDma,
        UnitPrng,
        UnitKeccak,
        UnitConv,
        UnitSamp,
        UnitMul,
        UnitRm,
        UnitRs,
        UnitCmp,
        UnitRoute
    };
    table_q.delete();
    add_step("reseed", '{UnitPrng}, '{NoRam}, lanes);
    // dpk_cmp is cleared as every job starts
    add_step("clear", '{UnitPrng, UnitCmp}, '{NoRam}, lanes);
    if (opcode == OpKeygen) begin
      add_step("draw seed_KEM and sigma", '{UnitPrng, UnitRoute}, '{RamScratch}, lanes);
      add_step("I(seed_KEM)", '{UnitPrng, UnitKeccak, UnitRoute}, '{RamScratch}, lanes);
      add_step("y and x", '{UnitPrng, UnitKeccak, UnitConv, UnitSamp, UnitRoute},
               '{RamScratch, RamCoef}, lanes);
      add_step("h", '{UnitPrng, UnitKeccak, UnitSamp, UnitRoute}, '{RamScratch, RamDense0}, lanes);
      add_step("x + h * y", '{UnitPrng, UnitConv, UnitMul, UnitRoute},
               '{RamCoef, RamDense0, RamAcc}, lanes);
      add_step("write ek and dk", '{UnitDma, UnitRoute}, '{RamScratch, RamAcc}, lanes);
      add_step("clear", '{UnitDma, UnitPrng, UnitKeccak, UnitConv, UnitSamp, UnitMul, UnitRoute},
               '{RamCoef, RamAcc, RamScratch}, lanes);
    end else begin
      // encapsulation, and decapsulation with the steps that only it has
      add_step("draw m and salt", '{UnitPrng, UnitRoute}, '{RamScratch}, lanes);
      add_step("read ek, H(ek)", '{UnitDma, UnitPrng, UnitKeccak, UnitRoute},
               '{RamScratch, RamDense0}, lanes);
      add_step("G", '{UnitPrng, UnitKeccak, UnitRoute}, '{RamScratch}, lanes);
      add_step("G with the salt read back", '{UnitPrng, UnitKeccak, UnitRoute},
               '{RamScratch, RamCt}, lanes);
      add_step("r2, e and r1", '{UnitPrng, UnitKeccak, UnitConv, UnitSamp, UnitRoute},
               '{RamScratch, RamCoef}, lanes);
      add_step("h", '{UnitPrng, UnitKeccak, UnitSamp, UnitRoute}, '{RamScratch, RamDense0}, lanes);
      add_step("product", '{UnitPrng, UnitConv, UnitMul, UnitRoute}, '{RamCoef, RamDense0, RamAcc},
               lanes);
      add_step("Encode", '{UnitRm, UnitRs, UnitRoute}, '{RamScratch, RamAcc}, lanes);
      add_step("write u, v and salt", '{UnitDma, UnitRoute}, '{RamScratch, RamAcc}, lanes);
      add_step("write K", '{UnitDma, UnitRoute}, '{RamScratch}, lanes);
      add_step("key port", '{UnitCmp, UnitRoute}, '{RamScratch}, lanes);
      if (opcode == OpDecaps) begin
        add_step("read ciphertext and dk", '{UnitDma, UnitRoute}, '{RamCt, RamScratch}, lanes);
        add_step("y", '{UnitPrng, UnitKeccak, UnitConv, UnitSamp, UnitRoute},
                 '{RamScratch, RamCoef}, lanes);
        add_step("u into the dense RAMs", '{UnitRoute}, '{RamCt, RamDense0}, lanes);
        add_step("u * y", '{UnitPrng, UnitConv, UnitMul, UnitRoute}, '{RamCoef, RamDense0, RamAcc},
                 lanes);
        add_step("v into the accumulator", '{UnitRoute}, '{RamCt, RamAcc}, lanes);
        add_step("decode", '{UnitPrng, UnitRm, UnitRs, UnitRoute}, '{RamAcc, RamScratch}, lanes);
        add_step("compare", '{UnitPrng, UnitCmp, UnitRoute}, '{RamAcc, RamCt}, lanes);
        add_step("J", '{UnitPrng, UnitKeccak, UnitRoute}, '{RamScratch, RamCt}, lanes);
        add_step("squeeze of K_bar or K' and theta'", '{UnitPrng, UnitKeccak, UnitCmp, UnitRoute},
                 '{RamScratch}, lanes);
        add_step("select K", '{UnitPrng, UnitCmp, UnitRoute}, '{NoRam}, lanes);
        add_step("clear",
                 '{
                     UnitDma,
                     UnitPrng,
                     UnitKeccak,
                     UnitConv,
                     UnitSamp,
                     UnitMul,
                     UnitRm,
                     UnitRs,
                     UnitRoute
                 },
                 '{RamCoef, RamAcc, RamScratch, RamDense0, RamCt}, MaxLanes);
        add_step("write K, clear dpk_cmp, the write buffers and the aligner",
                 '{UnitDma, UnitCmp, UnitRoute}, '{NoRam}, lanes);
        add_step("clear", every_unit, '{RamCoef, RamAcc, RamScratch}, lanes);
      end else begin
        add_step("clear", every_unit, '{RamCoef, RamAcc, RamScratch}, lanes);
      end
    end

    // a job stopped early drains its bursts first
    add_step("drain", '{UnitDma}, '{NoRam}, lanes);

    // Once the alarm is seen, the clear takes every unit, also in a key generation, which
    // otherwise leaves the decoders and dpk_cmp alone. The alarm can come after the table is built.
    add_alarm_step("clear", every_unit, '{RamCoef, RamAcc, RamScratch}, lanes);

    // the last write responses of the job may return during the sweep
    add_step("zeroize", '{UnitDma, UnitRoute}, '{RamCoef, RamAcc, RamScratch}, lanes);

    // a decapsulation sweeps every ram before its key leaves
    if (opcode == OpDecaps) begin
      add_step("zeroize before the key", '{UnitDma, UnitRoute},
               '{RamCoef, RamAcc, RamScratch, RamDense0, RamCt}, MaxLanes);
    end
  endfunction

  function automatic string units_name(input dpk_unit_vec_t unit_list);
    string names[NumUnits] = '{
        "dma",
        "prng",
        "keccak",
        "conv",
        "samp",
        "mul",
        "rm",
        "rs",
        "cmp",
        "route"
    };
    string s;
    s = "";
    for (int unsigned u = 0; u < NumUnits; u++)
    if (unit_list[u]) s = {s, s == "" ? "" : " ", names[u]};
    return s == "" ? "none" : s;
  endfunction

  function automatic string rams_name(input ram_vec_t ram_list);
    string names[NumRams] = '{
        "dense0",
        "dense1",
        "dense2",
        "dense3",
        "coef",
        "acc",
        "scratch",
        "ciphertext"
    };
    string s;
    s = "";
    for (int unsigned r = 0; r < NumRams; r++)
    if (ram_list[r]) s = {s, s == "" ? "" : " ", names[r]};
    return s == "" ? "none" : s;
  endfunction

  // the sweep of every ram and the flush of its read stages
  logic sweep_all;
  assign sweep_all = (seq_route_zero || seq_route_flush) && seq_route_zero_all;

  // the alarm seen in this job, its first cycle included
  function automatic bit alarm_seen();
    return alarm_job_q || (job_q && alarm);
  endfunction

  // A job runs from its start to its report. The sweep of every ram after reset, and the one that
  // an alarm seen just after the report starts, run with no job and are left to the idle test.
  string last_error;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= 1'b0;
      alarm_job_q <= 1'b0;
    end else begin
      if (host_seq_start) begin
        job_q <= 1'b1;
        lanes_q = 1 << host_seq_desc.lanes_log2;
        build_table(host_seq_desc.opcode, lanes_q);
      end else if (seq_host_done || seq_host_ready) begin
        job_q <= 1'b0;
      end

      if (job_q && alarm) alarm_job_q <= 1'b1;
      else if (!job_q) alarm_job_q <= 1'b0;

      if (check_steps && job_q) begin
        bit found;
        bit units_known;
        ram_vec_t allowed;
        string what;
        job_cycles++;
        found = (seq_all_unit_en == '0) && (ram_cs == '0);
        units_known = found;
        foreach (table_q[i]) begin
          if (table_q[i].after_alarm && !alarm_seen()) continue;
          if (table_q[i].unit_set == seq_all_unit_en) begin
            units_known = 1'b1;
            allowed = table_q[i].ram_set;
            // The sweep of every ram follows an alarm seen before the job-end sweep began, and
            // also one seen at the end of the job before, so it is read from the sequencer.
            if (sweep_all && table_q[i].name == "zeroize") allowed = '1;
            if ((ram_cs & ~allowed) == '0) found = 1'b1;
          end
        end
        if (!found) begin
          if (!units_known) what = {"units ", units_name(seq_all_unit_en), " enabled in no step"};
          else what = {"units ", units_name(seq_all_unit_en), " select ", rams_name(ram_cs)};
          // one report per change keeps the log short
          if (what != last_error) fail($sformatf("opcode %0d: %s", host_seq_desc.opcode, what));
          last_error = what;
        end else last_error = "";
      end

      if (check && !job_q && seq_host_ready) begin
        idle_cycles++;
        if (seq_all_unit_en != '0 || ram_any_cs || entropy_ready_o || key_valid_o) what_idle();
      end
    end
  end

  function automatic void what_idle();
    string what;
    what = $sformatf(
        "with no job, units %s enabled, rams %s selected, entropy ready %b, key valid %b",
        units_name(
            seq_all_unit_en
        ),
        rams_name(
            ram_cs
        ),
        entropy_ready_o,
        key_valid_o
    );
    if (what != last_error) fail(what);
    last_error = what;
  endfunction

  initial check = $test$plusargs("power_check");
  initial check_steps = $test$plusargs("power_steps");
  initial trace = $test$plusargs("power_trace");

  // draws from the prng by consumer: keccak, samp, mul, rm, rs, cmp
  logic [5:0] draws;
  assign draws = {
    cmp_prng_draw, rs_prng_draw, rm_prng_draw, mul_prng_draw, samp_prng_draw, keccak_prng_draw
  };

  // a step that enables the prng must draw from it or take entropy, the clear excepted
  function automatic bit prng_idle_allowed(input dpk_unit_vec_t unit_set);
    bit known;
    known = 1'b0;
    foreach (table_q[i]) begin
      if (table_q[i].unit_set == unit_set) begin
        known = 1'b1;
        if (table_q[i].name == "clear") return 1'b1;
      end
    end
    // a unit set in no row is reported already
    return !known;
  endfunction

  // trace of every unit set with the rams it selected, the draws and its length
  dpk_unit_vec_t units_prev_q;
  ram_vec_t rams_seen_q;
  logic [5:0] draws_seen_q;
  logic entropy_seen_q;
  longint unsigned since_q;
  longint unsigned cycle_q;
  always @(posedge clk_i) begin
    cycle_q <= cycle_q + 1;
    if (seq_all_unit_en != units_prev_q) begin
      string unit_names;
      string ram_names;
      unit_names = units_name(units_prev_q);
      ram_names  = rams_name(rams_seen_q);
      // The last permutation of a hash whose squeeze goes into dpk_cmp falls in that squeeze. A
      // step that an abort or alarm cuts short, which the drain follows, may end before its draw.
      if (check_steps && job_q && units_prev_q[UnitPrng] && draws_seen_q == '0 && !entropy_seen_q
          && (seq_all_unit_en != (dpk_unit_vec_t'(1) << UnitDma))
          && !prng_idle_allowed(
              units_prev_q
          ) && !(units_prev_q[UnitKeccak]
                 && (seq_all_unit_en == (units_prev_q | (dpk_unit_vec_t'(1) << UnitCmp)))))
        fail($sformatf(
             "opcode %0d: prng enabled with %s for %0d cycles without a draw",
             host_seq_desc.opcode,
             unit_names,
             cycle_q - since_q
             ));
      if (trace)
        $display(
            "power: cycle %0d units %s rams %s draws %b for %0d cycles",
            since_q,
            unit_names,
            ram_names,
            draws_seen_q,
            cycle_q - since_q
        );
      since_q <= cycle_q;
      rams_seen_q <= ram_cs;
      draws_seen_q <= draws;
      entropy_seen_q <= entropy_ready_o;
    end else begin
      rams_seen_q <= rams_seen_q | ram_cs;
      draws_seen_q <= draws_seen_q | draws;
      entropy_seen_q <= entropy_seen_q | entropy_ready_o;
    end
    units_prev_q <= seq_all_unit_en;
  end

  // edges of every gated clock, the multiplier lanes apart
  longint unsigned unit_edges[NumUnits];
  longint unsigned lane_edges[MaxLanes];

  for (genvar u = 0; u < NumUnits; u++) begin : g_unit_edges
    initial unit_edges[u] = 0;
    always @(posedge unit_clk[u]) unit_edges[u]++;
  end

  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane_edges
    initial lane_edges[l] = 0;
    always @(posedge lane_clk[l]) lane_edges[l]++;
  end

  function automatic longint unsigned gated_edges();
    longint unsigned total;
    total = 0;
    foreach (unit_edges[u]) total += unit_edges[u];
    foreach (lane_edges[l]) total += lane_edges[l];
    return total;
  endfunction

  // The clocks that ticked at an edge are read half a cycle later and compared with the enables
  // of the cycle that the edge closed. Every enabled unit has its edge. Within a job the other gates
  // follow the step table: exactly the step's units, or every unit while a job is cleared, drained
  // or zeroized. The dma may also run on its own gate, for its buffers and the host's transfers.
  localparam dpk_unit_vec_t AllUnits = '1;
  localparam dpk_unit_vec_t DmaUnit = dpk_unit_vec_t'(1) << UnitDma;

  longint unsigned unit_seen_q[NumUnits];
  longint unsigned lane_seen_q[MaxLanes];
  dpk_unit_vec_t edge_en_q;
  bit edge_job_q;
  bit edge_live_q;
  bit edge_ready_q;
  int unsigned gate_cycles = 0;
  string last_gate_error;

  always @(posedge clk_i) begin
    edge_en_q <= seq_all_unit_en;
    edge_job_q <= job_q;
    edge_live_q <= rst_ni;
    edge_ready_q <= seq_host_ready;
  end

  // a unit set can belong to a step and to the zeroization as well (dma and route)
  function automatic bit all_open_row(input dpk_unit_vec_t unit_set);
    foreach (table_q[i]) begin
      if (table_q[i].after_alarm && !alarm_seen()) continue;
      if ((table_q[i].unit_set == unit_set) && ((table_q[i].name == "clear")
          || (table_q[i].name == "drain") || (table_q[i].name == "zeroize")))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(negedge clk_i) begin
    dpk_unit_vec_t ticked, expected;
    logic [MaxLanes-1:0] lanes_ticked, lanes_expected;
    string what;
    for (int unsigned u = 0; u < NumUnits; u++) ticked[u] = unit_edges[u] != unit_seen_q[u];
    for (int unsigned l = 0; l < MaxLanes; l++) lanes_ticked[l] = lane_edges[l] != lane_seen_q[l];
    unit_seen_q = unit_edges;
    lane_seen_q = lane_edges;
    what = "";

    if (rst_ni && edge_live_q && (check || check_steps)) begin
      if ((edge_en_q & ~ticked) != '0)
        what = {"units ", units_name(edge_en_q & ~ticked), " enabled without a clock edge"};
    end

    if (rst_ni && edge_live_q && check_steps && edge_job_q) begin
      gate_cycles++;
      expected = edge_en_q;
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        lanes_expected[l] = expected[UnitMul] && (l < lanes_q);
      end
      if (all_open_row(edge_en_q) && ((ticked & ~DmaUnit) == (AllUnits & ~DmaUnit))) begin
        expected = AllUnits;
        lanes_expected = '1;
      end
      if ((ticked & ~DmaUnit) != (expected & ~DmaUnit))
        what = {"units ", units_name(edge_en_q), " enabled, clocks of ", units_name(ticked)};
      else if (lanes_ticked != lanes_expected)
        what = $sformatf("units %s enabled, lane clocks %b", units_name(edge_en_q), lanes_ticked);
    end

    if (rst_ni && edge_live_q && check && !edge_job_q && edge_ready_q) begin
      if (((ticked & ~DmaUnit) != '0) || (lanes_ticked != '0))
        what = {"with no job, clocks of ", units_name(ticked), " running"};
    end

    if (what != "") begin
      if (what != last_gate_error) fail($sformatf("opcode %0d: %s", host_seq_desc.opcode, what));
    end
    last_gate_error = what;
  end

endmodule

bind dpk_top dpk_power_chk u_power_chk (
    .*,
    .unit_clk({
      route_clk,
      cmp_clk,
      rs_clk,
      rm_clk,
      mul_clk,
      samp_clk,
      conv_clk,
      keccak_clk,
      prng_clk,
      u_dma.unit_clk
    }),
    .lane_clk(
    '{
        u_mul.g_lane[0].lane_clk,
        u_mul.g_lane[1].lane_clk,
        u_mul.g_lane[2].lane_clk,
        u_mul.g_lane[3].lane_clk
    }
    )
);
