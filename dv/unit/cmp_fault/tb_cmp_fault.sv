module tb_cmp_fault;

  import dpk_pkg::*;

  `include "fault_map.svh"

  localparam int unsigned KeyWords = KeyW / WordW;
  localparam int unsigned MaxVecWords = 8;
  localparam int unsigned MaxCycles = 512;
  localparam int unsigned TapeCycles = 4 * MaxCycles;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned FaultKinds = 3;
  localparam int TagChannel = 1000000;
  localparam logic [CtxW-1:0] JobCtx = CtxW'(5);

  typedef enum int unsigned {
    StepClear,
    StepKeyBar,
    StepKeyPrime,
    StepInitA,
    StepInitB,
    StepVectorVA,
    StepVectorVB,
    StepVectorUA,
    StepVectorUB,
    StepSelect,
    StepWrite0,
    StepWrite1,
    StepKeyOut,
    StepEnd
  } step_e;

  localparam int unsigned StepCount = int'(StepEnd) + 1;

  typedef enum int unsigned {
    FaultFlip,
    FaultStuck0,
    FaultStuck1,
    FaultNone
  } fault_e;

  typedef enum int unsigned {
    OutcomeSame,
    OutcomeChanged,
    OutcomeHung
  } outcome_e;

  typedef enum int unsigned {
    PhaseStart,
    PhaseReset,
    PhaseLoad,
    PhaseRun,
    PhaseHungReset,
    PhaseDone
  } phase_e;

  typedef enum logic [2:0] {
    ChannelWrite0,
    ChannelWrite1,
    ChannelBeat0,
    ChannelBeat1,
    ChannelSkip
  } channel_e;

  typedef struct packed {
    step_e      step;
    logic       started;
    logic [7:0] acc_word;
    logic [7:0] ct_word;
    logic [7:0] keccak_word;
  } bench_t;

  typedef struct packed {
    int               cycle;
    channel_e         channel;
    logic [KeyW-1:0]  data;
    logic             last;
    logic [StrbW-1:0] strb;
    logic [CtxW-1:0]  ctx;
  } event_t;

  logic clk;
  logic rst_n;
  logic en;
  logic clear;
  logic start;
  logic done;
  dpk_cmp_cmd_t cmd;
  dpk_param_t param;
  dpk_strm_t acc_strm0;
  dpk_strm_t acc_strm1;
  dpk_strm_t ct_strm;
  dpk_strm_t keccak_strm0;
  dpk_strm_t keccak_strm1;
  dpk_strm_t scratch_strm0;
  dpk_strm_t scratch_strm1;
  dpk_strm_t wr_strm0;
  dpk_strm_t wr_strm1;
  logic acc_ready;
  logic ct_ready;
  logic keccak_ready;
  logic scratch_ready;
  logic wr_ready;
  logic [CtxW-1:0] ctx;
  logic key_ok;
  logic key_valid;
  logic key_ready;
  logic key_share;
  logic [KeyW-1:0] key_data;
  logic [CtxW-1:0] key_ctx;
  logic [RandSampW-1:0] prng_rand;
  logic prng_valid;
  logic prng_draw;
  logic fault_load;
  logic [FaultBits-1:0] fault_state_in;
  logic [FaultBits-1:0] fault_stuck;
  logic [FaultBits-1:0] fault_value;
  logic [FaultBits-1:0] fault_state_out;

  dpk_cmp_fault dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .seq_cmp_en_i       (en),
      .seq_cmp_clear_i    (clear),
      .seq_cmp_start_i    (start),
      .seq_cmp_cmd_i      (cmd),
      .seq_all_param_i    (param),
      .cmp_seq_done_o     (done),
      .acc_cmp_strm0_i    (acc_strm0),
      .acc_cmp_strm1_i    (acc_strm1),
      .cmp_acc_ready_o    (acc_ready),
      .ct_cmp_strm_i      (ct_strm),
      .cmp_ct_ready_o     (ct_ready),
      .keccak_cmp_strm0_i (keccak_strm0),
      .keccak_cmp_strm1_i (keccak_strm1),
      .cmp_keccak_ready_o (keccak_ready),
      .cmp_wr_strm0_o     (wr_strm0),
      .cmp_wr_strm1_o     (wr_strm1),
      .wr_cmp_ready_i     (wr_ready),
      .scratch_cmp_strm0_i(scratch_strm0),
      .scratch_cmp_strm1_i(scratch_strm1),
      .cmp_scratch_ready_o(scratch_ready),
      .host_cmp_ctx_i     (ctx),
      .cmp_seq_key_ok_o   (key_ok),
      .key_valid_o        (key_valid),
      .key_ready_i        (key_ready),
      .key_data_o         (key_data),
      .key_ctx_o          (key_ctx),
      .key_share_o        (key_share),
      .prng_cmp_rand_i    (prng_rand),
      .prng_cmp_valid_i   (prng_valid),
      .cmp_prng_draw_o    (prng_draw),
      .fault_load_i       (fault_load),
      .fault_state_i      (fault_state_in),
      .fault_stuck_i      (fault_stuck),
      .fault_value_i      (fault_value),
      .fault_state_o      (fault_state_out)
  );

  // sizes and inputs of the running class
  int unsigned l_bits;
  int unsigned n_bits;
  int unsigned vector_words[2];
  int unsigned vector_bytes[2];
  logic [WordW-1:0] acc_value[2][MaxVecWords];
  logic [WordW-1:0] ct_value[2][MaxVecWords];
  logic [KeyW-1:0] key_bar;
  logic [KeyW-1:0] key_prime;
  logic [KeyW-1:0] expected_key;
  logic [WordW-1:0] forbidden[2 * KeyWords];
  string forbidden_label[2 * KeyWords];
  int forbidden_count;
  logic prime_forbidden;
  string class_name;

  // The randomness of a class is replayed in each of its runs, so that a faulty run that comes
  // back to the fault-free state of a cycle goes on exactly as the fault-free run.
  logic [RandSampW-1:0] rand_tape[TapeCycles];
  logic [WordW-1:0] mask_tape[StepCount][MaxVecWords];

  bench_t bench;
  event_t run_events[$];
  event_t all_events[$];

  // outputs of the running run
  logic [WordW-1:0] write_data[2][$];
  logic write_format_ok;
  logic [KeyW-1:0] beat_data[$];
  logic beat_share[$];
  logic beat_ctx_ok;
  int write_bytes[2];
  int beat_count[2];
  int skips;
  logic [WordW-1:0] seen_word[$];
  int seen_tag[$];
  int forbidden_hits;
  string forbidden_note;

  // fault-free run of the class
  logic [FaultBits-1:0] gold_state[MaxCycles];
  bench_t gold_bench[MaxCycles];
  event_t gold_events[$];
  int gold_cycles;
  int quiet0_from[FaultBits];
  int quiet1_from[FaultBits];

  // campaign position and the running run
  phase_e phase;
  int classes;
  int class_index;
  int class_vector;
  int class_word;
  int start_cycle;
  int fault_index;
  fault_e kind;
  int cycle;
  int bound;
  int stop_cycle;
  logic stop_later;
  logic new_class;
  logic next_run;
  event_t later_events[MaxCycles][$];
  logic later_hung[MaxCycles];
  logic later_valid[MaxCycles];
  logic golden;
  logic check_load;
  logic [FaultBits-1:0] loaded_state;
  logic [FaultBits-1:0] run_stuck;
  logic [FaultBits-1:0] run_value;
  int class_injected[FaultKinds];
  int class_changed[FaultKinds];
  int class_key[FaultKinds];
  int class_hung[FaultKinds];
  int class_forbidden[FaultKinds];

  int shard;
  int shards;
  int only_index;
  logic verbose;

  // directed cases of a class, run in place of the campaign
  logic directed_mode;
  string directed_name[$];
  int directed_index[$];
  fault_e directed_kind[$];
  int directed_start[$];
  logic directed_key[$];
  int directed_next;

  int errors;
  int reports;
  int fault_free_runs;
  int stopped_early;
  int stopped_later;
  longint simulated_cycles;
  int injected[FaultKinds];
  int changed[FaultKinds];
  int key_runs[FaultKinds];
  int hung[FaultKinds];
  int forbidden_runs[FaultKinds];

  // reference select of the unit contract, on unshared values
  function automatic logic [KeyW-1:0] model_select(logic equal_a, logic equal_b, logic loads_ok,
                                                   logic [KeyW-1:0] bar, logic [KeyW-1:0] prime,
                                                   logic [KeyW-1:0] random);
    logic [KeyW-1:0] e_a;
    logic [KeyW-1:0] e_b;
    logic [KeyW-1:0] key;
    e_a = {KeyW{equal_a}};
    e_b = {KeyW{equal_b}};
    key = bar ^ (e_b & (e_a & (prime ^ bar))) ^ ((e_a ^ e_b) & random);
    if (!loads_ok) key ^= random;
    return key;
  endfunction

  function automatic logic [StrbW-1:0] compared_bytes(int vector, int word);
    logic [StrbW-1:0] strb = '0;
    for (int b = 0; b < int'(StrbW); b++) begin
      strb[b] = (word * int'(StrbW) + b) < int'(vector_bytes[vector]);
    end
    return strb;
  endfunction

  function automatic logic model_equal();
    logic equal = 1'b1;
    for (int vector = 0; vector < 2; vector++) begin
      for (int word = 0; word < int'(vector_words[vector]); word++) begin
        logic [StrbW-1:0] strb = compared_bytes(vector, word);
        for (int b = 0; b < int'(StrbW); b++) begin
          if (strb[b] && acc_value[vector][word][8*b+:8] != ct_value[vector][word][8*b+:8]) begin
            equal = 1'b0;
          end
        end
      end
    end
    return equal;
  endfunction

  function automatic logic [WordW-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [KeyW-1:0] random_key();
    logic [KeyW-1:0] key;
    for (int w = 0; w < int'(KeyWords); w++) key[WordW*w+:WordW] = random_word();
    return key;
  endfunction

  // no word of K' or K' ^ K_bar is zero or a word of K_bar, so no clean output matches by chance
  function automatic logic keys_distinct();
    logic [WordW-1:0] prime;
    logic [WordW-1:0] both;
    for (int w = 0; w < int'(KeyWords); w++) begin
      prime = key_prime[WordW*w+:WordW];
      both  = prime ^ key_bar[WordW*w+:WordW];
      if (prime == '0 || both == '0) return 1'b0;
      for (int v = 0; v < int'(KeyWords); v++) begin
        if (prime == key_bar[WordW*v+:WordW] || both == key_bar[WordW*v+:WordW]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic is_command(step_e step);
    return step != StepClear && step != StepEnd;
  endfunction

  function automatic logic is_key_step(step_e step);
    return step == StepWrite0 || step == StepWrite1 || step == StepKeyOut;
  endfunction

  function automatic dpk_cmp_cmd_t step_command(step_e step);
    dpk_cmp_cmd_t command;
    command = '0;
    case (step)
      StepKeyBar: command.mode = CmpKeyBar;
      StepKeyPrime: command.mode = CmpKeyPrime;
      StepInitA: command.mode = CmpInit;
      StepInitB: begin
        command.mode = CmpInit;
        command.pass = CmpPassB;
      end
      StepVectorVA, StepVectorUA: command.mode = CmpWords;
      StepVectorVB, StepVectorUB: begin
        command.mode = CmpWords;
        command.pass = CmpPassB;
      end
      StepSelect: command.mode = CmpSelect;
      StepWrite0: command.mode = CmpKeyWrite;
      StepWrite1: begin
        command.mode  = CmpKeyWrite;
        command.share = 1'b1;
      end
      StepKeyOut: command.mode = CmpKeyOut;
      default: command = '0;
    endcase
    return command;
  endfunction

  function automatic int step_vector(step_e step);
    case (step)
      StepVectorVA, StepVectorVB: return 0;
      StepVectorUA, StepVectorUB: return 1;
      default: return -1;
    endcase
  endfunction

  function automatic string step_name(step_e step);
    case (step)
      StepClear: return "clear";
      StepKeyBar: return "CmpKeyBar";
      StepKeyPrime: return "CmpKeyPrime";
      StepInitA: return "CmpInit pass A";
      StepInitB: return "CmpInit pass B";
      StepVectorVA: return "CmpWords v pass A";
      StepVectorVB: return "CmpWords v pass B";
      StepVectorUA: return "CmpWords u pass A";
      StepVectorUB: return "CmpWords u pass B";
      StepSelect: return "CmpSelect";
      StepWrite0: return "CmpKeyWrite share 0";
      StepWrite1: return "CmpKeyWrite share 1";
      StepKeyOut: return "CmpKeyOut";
      default: return "end";
    endcase
  endfunction

  function automatic string kind_name(fault_e kind);
    case (kind)
      FaultFlip: return "flip";
      FaultStuck0: return "stuck-at-0";
      FaultStuck1: return "stuck-at-1";
      default: return "none";
    endcase
  endfunction

  // inputs of one cycle from the bench state, applied at the clock edge that starts the cycle
  task automatic drive(int cycle);
    int vector;
    logic [KeyW-1:0] key;
    dpk_strm_t acc0;
    dpk_strm_t acc1;
    dpk_strm_t ct;
    dpk_strm_t keccak0;
    dpk_strm_t keccak1;
    acc0 = '0;
    acc1 = '0;
    ct = '0;
    keccak0 = '0;
    keccak1 = '0;

    vector = step_vector(bench.step);
    if (bench.started && vector >= 0) begin
      if (int'(bench.acc_word) < int'(vector_words[vector])) begin
        acc0.valid = 1'b1;
        acc0.last = int'(bench.acc_word) == int'(vector_words[vector]) - 1;
        acc0.strb = compared_bytes(vector, int'(bench.acc_word));
        acc1 = acc0;
        acc0.data = acc_value[vector][bench.acc_word] ^ mask_tape[bench.step][bench.acc_word];
        acc1.data = mask_tape[bench.step][bench.acc_word];
      end
      if (int'(bench.ct_word) < int'(vector_words[vector])) begin
        ct.valid = 1'b1;
        ct.last  = int'(bench.ct_word) == int'(vector_words[vector]) - 1;
        ct.strb  = compared_bytes(vector, int'(bench.ct_word));
        ct.data  = ct_value[vector][bench.ct_word];
      end
    end

    if (bench.started && (bench.step == StepKeyBar || bench.step == StepKeyPrime) &&
        int'(bench.keccak_word) < int'(KeyWords)) begin
      key = bench.step == StepKeyBar ? key_bar : key_prime;
      keccak0.valid = 1'b1;
      keccak0.last = int'(bench.keccak_word) == int'(KeyWords) - 1;
      keccak0.strb = '1;
      keccak1 = keccak0;
      keccak0.data = key[WordW*bench.keccak_word+:WordW] ^ mask_tape[bench.step][bench.keccak_word];
      keccak1.data = mask_tape[bench.step][bench.keccak_word];
    end

    en <= 1'b1;
    clear <= bench.step == StepClear;
    start <= is_command(bench.step) && !bench.started;
    cmd <= step_command(bench.step);
    acc_strm0 <= acc0;
    acc_strm1 <= acc1;
    ct_strm <= ct;
    keccak_strm0 <= keccak0;
    keccak_strm1 <= keccak1;
    prng_rand <= rand_tape[cycle];
  endtask

  task automatic idle_inputs();
    en <= 1'b0;
    clear <= 1'b0;
    start <= 1'b0;
    acc_strm0 <= '0;
    acc_strm1 <= '0;
    ct_strm <= '0;
    keccak_strm0 <= '0;
    keccak_strm1 <= '0;
  endtask

  function automatic void next_step();
    bench.step = step_e'(int'(bench.step) + 1);
    bench.started = 1'b0;
    bench.acc_word = '0;
    bench.ct_word = '0;
    bench.keccak_word = '0;
  endfunction

  // handshakes and outputs of the cycle that ends at this clock edge, then the next bench state
  function automatic void observe(int cycle);
    if (acc_strm0.valid && acc_ready) bench.acc_word++;
    if (ct_strm.valid && ct_ready) bench.ct_word++;
    if (keccak_strm0.valid && keccak_ready) bench.keccak_word++;

    if (wr_strm0.valid && wr_ready) begin
      run_events.push_back('{cycle, ChannelWrite0, KeyW'(wr_strm0.data), wr_strm0.last,
                           wr_strm0.strb, '0});
    end
    if (wr_strm1.valid && wr_ready) begin
      run_events.push_back('{cycle, ChannelWrite1, KeyW'(wr_strm1.data), wr_strm1.last,
                           wr_strm1.strb, '0});
    end
    if (key_valid && key_ready) begin
      run_events.push_back('{cycle, key_share ? ChannelBeat1 : ChannelBeat0, key_data, 1'b1, '1,
                           key_ctx});
    end

    if (bench.step == StepClear) next_step();
    else if (!bench.started) bench.started = 1'b1;
    else if (done) next_step();

    // As the sequencer does, a key step is passed over unless the load count of the output
    // register allows the key when the step comes up. The record then carries KEY.
    while (is_key_step(bench.step) && !bench.started && !key_ok) begin
      run_events.push_back('{cycle, ChannelSkip, '0, 1'b0, '0, '0});
      next_step();
    end
  endfunction

  // forbidden words
  function automatic int forbidden_index(logic [WordW-1:0] word);
    for (int f = 0; f < forbidden_count; f++) if (word == forbidden[f]) return f;
    return -1;
  endfunction

  function automatic string forbidden_key(logic [KeyW-1:0] data);
    if (data == (key_prime ^ key_bar)) return "K' ^ K_bar";
    if (prime_forbidden && data == key_prime) return "K'";
    return "";
  endfunction

  function automatic string tag_name(int tag);
    int channel = tag / TagChannel;
    int ordinal = (tag % TagChannel) / int'(KeyWords);
    int position = tag % int'(KeyWords);
    case (channel_e'(channel))
      ChannelWrite0: return $sformatf("key write share 0 word %0d", ordinal);
      ChannelWrite1: return $sformatf("key write share 1 word %0d", ordinal);
      ChannelBeat0: return $sformatf("key beat %0d (share 0) word %0d", ordinal, position);
      default: return $sformatf("key beat %0d (share 1) word %0d", ordinal, position);
    endcase
  endfunction

  function automatic void flag(string note);
    if (forbidden_hits == 0) forbidden_note = note;
    forbidden_hits++;
  endfunction

  // every output word alone and XORed with every earlier output word of the run
  function automatic void check_word(logic [WordW-1:0] word, int tag);
    int index = forbidden_index(word);
    if (index >= 0) flag($sformatf("%s = %016h, %s", tag_name(tag), word, forbidden_label[index]));
    foreach (seen_word[i]) begin
      index = forbidden_index(word ^ seen_word[i]);
      if (index >= 0) begin
        string pair;
        pair = {tag_name(tag), " ^ ", tag_name(seen_tag[i])};
        flag($sformatf("%s = %016h, %s", pair, word ^ seen_word[i], forbidden_label[index]));
      end
    end
    seen_word.push_back(word);
    seen_tag.push_back(tag);
  endfunction

  function automatic void take_event(event_t item);
    int channel = int'(item.channel);
    int ordinal;
    string name;
    if (item.channel == ChannelSkip) begin
      skips++;
    end else if (channel < 2) begin
      ordinal = write_data[channel].size();
      check_word(item.data[WordW-1:0], TagChannel * channel + int'(KeyWords) * ordinal);
      if (item.strb != '1 || item.last != (ordinal == int'(KeyWords) - 1)) write_format_ok = 1'b0;
      write_data[channel].push_back(item.data[WordW-1:0]);
      write_bytes[channel] += $countones(item.strb);
    end else begin
      ordinal = beat_data.size();
      for (int w = 0; w < int'(KeyWords); w++) begin
        check_word(item.data[WordW*w+:WordW], TagChannel * channel + int'(KeyWords) * ordinal + w);
      end
      name = forbidden_key(item.data);
      if (name != "") flag($sformatf("key beat %0d = %s", ordinal, name));
      foreach (beat_data[i]) begin
        name = forbidden_key(item.data ^ beat_data[i]);
        if (name != "") flag($sformatf("key beat %0d ^ key beat %0d = %s", ordinal, i, name));
      end
      if (item.ctx != JobCtx) beat_ctx_ok = 1'b0;
      beat_data.push_back(item.data);
      beat_share.push_back(item.channel == ChannelBeat1);
      beat_count[channel-2]++;
    end
  endfunction

  // a delivered key that recombines to zero: a key write of each share, word by word, or a share 0
  // beat with a share 1 beat
  function automatic void check_zero_keys();
    int groups;
    logic zero;
    groups = (write_data[0].size() < write_data[1].size()) ? write_data[0].size()
        : write_data[1].size();
    groups = groups / int'(KeyWords);
    for (int g = 0; g < groups; g++) begin
      zero = 1'b1;
      for (int w = 0; w < int'(KeyWords); w++) begin
        int at;
        at = g * int'(KeyWords) + w;
        if (write_data[0][at] != write_data[1][at]) zero = 1'b0;
      end
      if (zero) flag($sformatf("key writes %0d of share 0 and share 1 recombine to zero", g));
    end
    foreach (beat_data[i]) begin
      foreach (beat_data[j]) begin
        if (!beat_share[i] && beat_share[j] && beat_data[i] == beat_data[j]) begin
          flag($sformatf("key beats %0d and %0d recombine to zero", i, j));
        end
      end
    end
  endfunction

  // the host's count: 32 key bytes into each share buffer and one beat of each share, or KEY
  function automatic logic record_key();
    return write_bytes[0] != KeyW / 8 || write_bytes[1] != KeyW / 8 || beat_count[0] != 1
        || beat_count[1] != 1;
  endfunction

  function automatic void clear_outputs();
    write_data[0].delete();
    write_data[1].delete();
    beat_data.delete();
    beat_share.delete();
    seen_word.delete();
    seen_tag.delete();
    write_format_ok = 1'b1;
    beat_ctx_ok = 1'b1;
    write_bytes = '{0, 0};
    beat_count = '{0, 0};
    skips = 0;
    forbidden_hits = 0;
    forbidden_note = "";
  endfunction

  function automatic void score_events();
    clear_outputs();
    foreach (all_events[e]) take_event(all_events[e]);
    check_zero_keys();
  endfunction

  // a key step passed over never counts as a delivery
  function automatic logic output_matches();
    logic [KeyW-1:0] written;
    if (skips != 0 || record_key()) return 1'b0;
    if (write_data[0].size() != int'(KeyWords) || write_data[1].size() != int'(KeyWords)) begin
      return 1'b0;
    end
    written = written_key();
    if (written != expected_key) return 1'b0;
    if (beat_data.size() != 2 || beat_share[0] != 1'b0 || beat_share[1] != 1'b1) return 1'b0;
    return (beat_data[0] ^ beat_data[1]) == expected_key;
  endfunction

  function automatic logic [KeyW-1:0] written_key();
    logic [KeyW-1:0] written;
    for (int w = 0; w < int'(KeyWords); w++) begin
      written[WordW*w+:WordW] = write_data[0][w] ^ write_data[1][w];
    end
    return written;
  endfunction

  function automatic string describe_output();
    string text;
    logic [KeyW-1:0] written = '0;
    text = $sformatf("%0d and %0d key words", write_data[0].size(), write_data[1].size());
    text = {text, $sformatf(", %0d beats", beat_data.size())};
    if (skips != 0) text = {text, $sformatf(", %0d key steps passed over", skips)};
    if (!write_format_ok) text = {text, ", wrong strobes or last"};
    if (!beat_ctx_ok) text = {text, ", wrong beat context"};
    if (write_data[0].size() >= int'(KeyWords) && write_data[1].size() >= int'(KeyWords)) begin
      written = written_key();
      text = {text, $sformatf(", written %064h", written)};
    end
    if (beat_data.size() >= 2) begin
      text = {text, $sformatf(", beats %064h", beat_data[0] ^ beat_data[1])};
    end
    return {text, $sformatf(", expected %064h", expected_key)};
  endfunction

  // first cycle from which a bit keeps one value to the end of the fault-free run
  function automatic void find_quiet_cycles();
    for (int index = 0; index < int'(FaultBits); index++) begin
      quiet0_from[index] = gold_cycles;
      quiet1_from[index] = gold_cycles;
    end
    for (int cycle = gold_cycles - 1; cycle >= 0; cycle--) begin
      for (int index = 0; index < int'(FaultBits); index++) begin
        if (gold_state[cycle][index]) begin
          if (quiet1_from[index] == cycle + 1) quiet1_from[index] = cycle;
        end else begin
          if (quiet0_from[index] == cycle + 1) quiet0_from[index] = cycle;
        end
      end
    end
  endfunction

  function automatic int quiet_from(fault_e kind, int index);
    case (kind)
      FaultStuck0: return quiet0_from[index];
      FaultStuck1: return quiet1_from[index];
      default: return 0;
    endcase
  endfunction

  function automatic event_t word_event(channel_e channel, int ordinal, logic [WordW-1:0] data);
    return '{0, channel, KeyW'(data), ordinal == int'(KeyWords) - 1, '1, JobCtx};
  endfunction

  function automatic void push_clean_key(logic [KeyW-1:0] mask);
    for (int w = 0; w < int'(KeyWords); w++) begin
      all_events.push_back(
          word_event(ChannelWrite0, w, expected_key[WordW*w+:WordW] ^ mask[WordW*w+:WordW]));
    end
    for (int w = 0; w < int'(KeyWords); w++) begin
      all_events.push_back(word_event(ChannelWrite1, w, mask[WordW*w+:WordW]));
    end
    all_events.push_back('{0, ChannelBeat0, expected_key ^ mask, 1'b1, '1, JobCtx});
    all_events.push_back('{0, ChannelBeat1, mask, 1'b1, '1, JobCtx});
  endfunction

  // The checks of the class see a clean sharing of the fault-free key, then K' ^ K_bar split over
  // the two shares of a word and of a beat, for differing inputs a plain word of K', a zero key
  // written and sent, and key steps passed over with and without the other deliveries.
  function automatic void check_the_checks();
    logic [KeyW-1:0] mask;
    logic [KeyW-1:0] both;
    int hits[8];
    mask = random_key();
    both = key_prime ^ key_bar;

    for (int test = 0; test < 8; test++) begin
      all_events.delete();
      case (test)
        0: push_clean_key(mask);
        1: begin
          all_events.push_back(word_event(ChannelWrite0, 0, mask[WordW-1:0]));
          all_events.push_back(word_event(ChannelWrite1, 0, mask[WordW-1:0] ^ both[2*WordW+:WordW]
                               ));
        end
        2: begin
          all_events.push_back('{0, ChannelBeat0, mask, 1'b1, '1, JobCtx});
          all_events.push_back('{0, ChannelBeat1, mask ^ both, 1'b1, '1, JobCtx});
        end
        3: all_events.push_back(word_event(ChannelWrite1, 0, key_prime[3*WordW+:WordW]));
        4: begin
          for (int w = 0; w < int'(KeyWords); w++) begin
            all_events.push_back(word_event(ChannelWrite0, w, mask[WordW*w+:WordW]));
            all_events.push_back(word_event(ChannelWrite1, w, mask[WordW*w+:WordW]));
          end
        end
        5: begin
          all_events.push_back('{0, ChannelBeat0, mask, 1'b1, '1, JobCtx});
          all_events.push_back('{0, ChannelBeat1, mask, 1'b1, '1, JobCtx});
        end
        6: begin
          push_clean_key(mask);
          all_events.push_back('{0, ChannelSkip, '0, 1'b0, '0, '0});
        end
        default: begin
          for (int k = 0; k < 3; k++) all_events.push_back('{0, ChannelSkip, '0, 1'b0, '0, '0});
        end
      endcase
      score_events();
      hits[test] = forbidden_hits;
      if (test == 0 && !(output_matches() && write_format_ok && !record_key())) hits[test] = -1;
      if (test >= 6 && (output_matches() || (test == 7 && !record_key()))) hits[test] = -1;
    end

    if (hits[0] != 0 || hits[1] == 0 || hits[2] == 0 || (hits[3] == 0) == prime_forbidden
        || hits[4] == 0 || hits[5] == 0 || hits[6] != 0 || hits[7] != 0) begin
      $fatal(1, "class %s: the output checks do not work (%0d %0d %0d %0d %0d %0d %0d %0d)",
             class_name, hits[0], hits[1], hits[2], hits[3], hits[4], hits[5], hits[6], hits[7]);
    end
  endfunction

  // inputs, keys and randomness of one input class
  function automatic void setup_class(int index);
    logic equal;
    class_vector = index < int'(vector_words[0]) ? 0 : index < classes - 1 ? 1 : -1;
    class_word   = class_vector == 1 ? index - int'(vector_words[0]) : index;
    if (class_vector < 0) class_name = "equal";
    else class_name = $sformatf("%s%0d", class_vector == 0 ? "v" : "u", class_word);

    do begin
      key_bar   = random_key();
      key_prime = random_key();
    end while (!keys_distinct());
    for (int vector = 0; vector < 2; vector++) begin
      for (int word = 0; word < int'(MaxVecWords); word++) begin
        logic [StrbW-1:0] strb;
        strb = compared_bytes(vector, word);
        acc_value[vector][word] = random_word();
        ct_value[vector][word] = random_word();
        for (int b = 0; b < int'(StrbW); b++) begin
          if (strb[b]) ct_value[vector][word][8*b+:8] = acc_value[vector][word][8*b+:8];
        end
      end
    end
    if (class_vector >= 0) begin
      int bit_index;
      bit_index = $urandom_range(0, 8 * $countones(compared_bytes(class_vector, class_word)) - 1);
      ct_value[class_vector][class_word] ^= WordW'(1) << bit_index;
    end
    for (int cycle = 0; cycle < int'(TapeCycles); cycle++) begin
      for (int b = 0; b < int'(RandSampW); b += 32) rand_tape[cycle][b+:32] = $urandom();
    end
    for (int step = 0; step < int'(StepCount); step++) begin
      for (int word = 0; word < int'(MaxVecWords); word++) mask_tape[step][word] = random_word();
    end

    equal = model_equal();
    if (equal != (class_vector < 0)) begin
      $fatal(1, "class %s: the inputs are not what the class names", class_name);
    end
    expected_key = model_select(equal, equal, 1'b1, key_bar, key_prime, random_key());

    forbidden_count = 0;
    prime_forbidden = !equal;
    for (int w = 0; w < int'(KeyWords); w++) begin
      if (prime_forbidden) begin
        forbidden[forbidden_count] = key_prime[WordW*w+:WordW];
        forbidden_label[forbidden_count++] = $sformatf("word %0d of K'", w);
      end
      forbidden[forbidden_count] = key_prime[WordW*w+:WordW] ^ key_bar[WordW*w+:WordW];
      forbidden_label[forbidden_count++] = $sformatf("word %0d of K' ^ K_bar", w);
    end

    for (int k = 0; k < int'(FaultKinds); k++) begin
      class_injected[k] = 0;
      class_changed[k] = 0;
      class_key[k] = 0;
      class_hung[k] = 0;
      class_forbidden[k] = 0;
    end
    check_the_checks();
    start_cycle = -1;
    fault_index = -1;
    kind = FaultNone;
    gold_cycles = int'(MaxCycles);
  endfunction

  // The next run of the campaign: the fault-free run from reset, the fault-free run from the
  // saved state of each of its cycles, then for every register bit of this shard and every kind
  // the faults from the last cycle back to the first.
  function automatic logic advance();
    if (fault_index < 0) begin
      if (start_cycle < gold_cycles - 1) begin
        start_cycle++;
        return 1'b1;
      end
      fault_index = only_index >= 0 ? only_index : shard;
      kind = FaultFlip;
    end else if (start_cycle > 0) begin
      start_cycle--;
      return 1'b1;
    end else if (kind != FaultStuck1) begin
      kind = fault_e'(int'(kind) + 1);
    end else begin
      fault_index = only_index >= 0 ? int'(FaultBits) : fault_index + shards;
      kind = FaultFlip;
    end
    start_cycle = gold_cycles - 1;
    for (int t = 0; t < int'(MaxCycles); t++) later_valid[t] = 1'b0;
    return fault_index < int'(FaultBits);
  endfunction

  function automatic int bit_index(string name);
    for (int i = 0; i < int'(FaultBits); i++) if (FaultName[i] == name) return i;
    $fatal(1, "no register bit %s in the copy", name);
    return -1;
  endfunction

  // a register of the fault-free run at a cycle, from the bits of the copy
  function automatic int gold_value(int cycle, string name, int width);
    int value = 0;
    for (int b = 0; b < width; b++) begin
      if (gold_state[cycle][bit_index($sformatf("%s[%0d]", name, b))]) value |= 1 << b;
    end
    return value;
  endfunction

  // the cycle of the fault-free run in which the select takes its draw with this count
  function automatic int select_cycle(int draw);
    for (int cycle = 0; cycle < gold_cycles; cycle++) begin
      if (gold_value(cycle, "state_q", 4) == int'(dpk_cmp_pkg::StSelect)
          && gold_value(cycle, "phase_q", 3) == draw) begin
        return cycle;
      end
    end
    $fatal(1, "class %s: no select draw %0d in the fault-free run", class_name, draw);
    return -1;
  endfunction

  function automatic void add_directed(string name, string place, fault_e kind, int start,
                                       logic key);
    directed_name.push_back(name);
    directed_index.push_back(bit_index(place));
    directed_kind.push_back(kind);
    directed_start.push_back(start);
    directed_key.push_back(key);
  endfunction

  // The load enable of the output register stuck either way, and the select's draw counter
  // flipped so that the select is cut short or runs long. Each of these leaves the load count off
  // its one complete select, so every key step must be passed over. A flip that only skips the
  // first draw still loads four words, so the only rule for it is no forbidden output.
  function automatic void make_directed();
    int first;
    directed_name.delete();
    directed_index.delete();
    directed_kind.delete();
    directed_start.delete();
    directed_key.delete();
    first = select_cycle(0);
    add_directed("sel_write_q stuck at 0 from reset", "sel_write_q[0]", FaultStuck0, 0, 1'b1);
    add_directed("sel_write_q stuck at 1 from reset", "sel_write_q[0]", FaultStuck1, 0, 1'b1);
    add_directed("sel_write_q stuck at 0 from the select", "sel_write_q[0]", FaultStuck0, first,
                 1'b1);
    add_directed("sel_write_q stuck at 1 from the select", "sel_write_q[0]", FaultStuck1, first,
                 1'b1);
    add_directed("phase_q[2] flipped at draw 0, 0 to 4", "phase_q[2]", FaultFlip, first, 1'b1);
    add_directed("phase_q[1] flipped at draw 0, 0 to 2", "phase_q[1]", FaultFlip, first, 1'b1);
    add_directed("phase_q[1] flipped at draw 1, 1 to 3", "phase_q[1]", FaultFlip,
                 select_cycle(1), 1'b1);
    add_directed("phase_q[0] flipped at draw 2, 2 to 3", "phase_q[0]", FaultFlip,
                 select_cycle(2), 1'b1);
    add_directed("phase_q[0] flipped at draw 3, 3 to 2", "phase_q[0]", FaultFlip,
                 select_cycle(3), 1'b1);
    add_directed("phase_q[2] flipped at draw 1, 1 to 5", "phase_q[2]", FaultFlip,
                 select_cycle(1), 1'b1);
    add_directed("phase_q[0] flipped at draw 0, 0 to 1", "phase_q[0]", FaultFlip, first, 1'b0);
    directed_next = 0;
  endfunction

  function automatic logic advance_directed();
    if (fault_index < 0 && start_cycle < gold_cycles - 1) begin
      start_cycle++;
      return 1'b1;
    end
    if (fault_index < 0) make_directed();
    else directed_next++;
    if (directed_next >= directed_index.size()) return 1'b0;
    fault_index = directed_index[directed_next];
    kind = directed_kind[directed_next];
    start_cycle = directed_start[directed_next];
    for (int t = 0; t < int'(MaxCycles); t++) later_valid[t] = 1'b0;
    return 1'b1;
  endfunction

  // a case that must give KEY passes over all three key steps and delivers nothing
  function automatic void check_directed(outcome_e outcome);
    logic none;
    string status;
    none = skips == 3 && write_data[0].size() == 0 && write_data[1].size() == 0
        && beat_data.size() == 0 && record_key();
    status = "OK";
    if (record_key()) status = "KEY";
    $display("DIRECTED class %s, %s: %s, record %s, %s", class_name, directed_name[directed_next],
             outcome.name(), status, describe_output());
    if (outcome == OutcomeHung || forbidden_hits != 0 || (directed_key[directed_next] && !none))
    begin
      $error("class %s, %s: not the expected outcome", class_name, directed_name[directed_next]);
      errors++;
    end
  endfunction

  task automatic print_class();
    int all[5];
    all = '{0, 0, 0, 0, 0};
    for (int k = 0; k < int'(FaultKinds); k++) begin
      $display("class %-6s %-10s injected %0d changed %0d key %0d hung %0d forbidden %0d",
               class_name, kind_name(fault_e'(k)), class_injected[k], class_changed[k],
               class_key[k], class_hung[k], class_forbidden[k]);
      injected[k] += class_injected[k];
      changed[k] += class_changed[k];
      key_runs[k] += class_key[k];
      hung[k] += class_hung[k];
      forbidden_runs[k] += class_forbidden[k];
      all[0] += class_injected[k];
      all[1] += class_changed[k];
      all[2] += class_key[k];
      all[3] += class_hung[k];
      all[4] += class_forbidden[k];
    end
    $display("class %-6s %-10s injected %0d changed %0d key %0d hung %0d forbidden %0d",
             class_name, "all", all[0], all[1], all[2], all[3], all[4]);
    $display("class %s: %0d cycles fault-free", class_name, gold_cycles);
  endtask

  task automatic finish_campaign();
    int all[5];
    all = '{0, 0, 0, 0, 0};
    for (int k = 0; k < int'(FaultKinds); k++) begin
      string name;
      name = kind_name(fault_e'(k));
      $display("total        %-10s injected %0d changed %0d key %0d hung %0d forbidden %0d", name,
               injected[k], changed[k], key_runs[k], hung[k], forbidden_runs[k]);
      all[0] += injected[k];
      all[1] += changed[k];
      all[2] += key_runs[k];
      all[3] += hung[k];
      all[4] += forbidden_runs[k];
    end
    $display("total        %-10s injected %0d changed %0d key %0d hung %0d forbidden %0d", "all",
             all[0], all[1], all[2], all[3], all[4]);
    $display("fault-free runs %0d, cycles simulated %0d", fault_free_runs, simulated_cycles);
    $display("faulty runs ended in the fault-free state %0d, in the state of a later fault %0d",
             stopped_early, stopped_later);

    if (FaultBits < NetlistBits) begin
      $error("the copy reaches %0d register bits, the netlist has %0d", FaultBits, NetlistBits);
      errors++;
    end
    if (all[0] == 0) begin
      $error("no fault was injected");
      errors++;
    end
    if (errors == 0 && all[4] == 0) begin
      if (directed_mode) begin
        $display("PASS tb_cmp_fault directed: %0d cases, %0d changed the output, %0d hung",
                 all[0], all[1], all[3]);
      end else begin
        $display("PASS tb_cmp_fault shard %0d of %0d: %0d faults, %0d changed the output, %0d hung",
                 shard, shards, all[0], all[1], all[3]);
      end
      $finish;
    end else begin
      $fatal(1, "FAIL tb_cmp_fault shard %0d of %0d: %0d forbidden outputs, %0d errors", shard,
             shards, all[4], errors);
    end
  endtask

  // set up the run at the current campaign position, from reset or from a saved state
  task automatic begin_run();
    run_events.delete();
    stop_cycle = -1;
    stop_later = 1'b0;
    golden = start_cycle < 0;
    bound = golden ? int'(MaxCycles) - 1 : 3 * gold_cycles + 16;
    idle_inputs();
    if (golden) begin
      rst_n <= 1'b0;
      fault_stuck <= '0;
      fault_value <= '0;
      phase = PhaseReset;
    end else begin
      loaded_state = gold_state[start_cycle];
      run_stuck = '0;
      run_value = '0;
      case (kind)
        FaultFlip: loaded_state[fault_index] = ~loaded_state[fault_index];
        FaultStuck0: run_stuck[fault_index] = 1'b1;
        FaultStuck1: begin
          run_stuck[fault_index] = 1'b1;
          run_value[fault_index] = 1'b1;
        end
        default: ;
      endcase
      fault_state_in <= loaded_state;
      fault_stuck <= run_stuck;
      fault_value <= run_value;
      fault_load <= 1'b1;
      phase = PhaseLoad;
    end
  endtask

  // outputs and outcome of the finished run, then the next run
  task automatic end_run();
    outcome_e outcome;
    logic hung_run;

    if (golden) gold_events = run_events;
    all_events.delete();
    if (!golden) begin
      foreach (gold_events[e]) begin
        if (gold_events[e].cycle < start_cycle) all_events.push_back(gold_events[e]);
      end
    end
    foreach (run_events[e]) all_events.push_back(run_events[e]);
    if (stop_cycle >= 0 && !stop_later) begin
      foreach (gold_events[e]) begin
        if (gold_events[e].cycle >= stop_cycle) all_events.push_back(gold_events[e]);
      end
    end
    if (stop_cycle >= 0 && stop_later) begin
      foreach (later_events[stop_cycle][e]) all_events.push_back(later_events[stop_cycle][e]);
    end
    score_events();

    hung_run = stop_cycle >= 0 ? stop_later && later_hung[stop_cycle] : bench.step != StepEnd;
    outcome  = hung_run ? OutcomeHung : output_matches() ? OutcomeSame : OutcomeChanged;
    fault_stuck <= '0;
    fault_value <= '0;

    if (kind != FaultNone) begin
      later_events[start_cycle].delete();
      foreach (all_events[e]) begin
        if (all_events[e].cycle >= start_cycle) later_events[start_cycle].push_back(all_events[e]);
      end
      later_hung[start_cycle]  = hung_run;
      later_valid[start_cycle] = 1'b1;
    end

    if (kind == FaultNone) begin
      fault_free_runs++;
      if (outcome != OutcomeSame || forbidden_hits != 0 || !write_format_ok || !beat_ctx_ok) begin
        string from;
        from = golden ? "reset" : $sformatf("cycle %0d", start_cycle);
        $fatal(1, "class %s: the fault-free run from %s gave another output than the model: %s",
               class_name, from, describe_output());
      end
      if (golden) begin
        gold_cycles = cycle;
        find_quiet_cycles();
      end
    end else begin
      if (verbose) begin
        $display("run %s of %s from cycle %0d: %s, stopped at %0d (%s), %s", kind_name(kind),
                 FaultName[fault_index], start_cycle, outcome.name(), stop_cycle,
                 stop_later ? "later fault" : "fault-free", describe_output());
      end
      class_injected[kind]++;
      if (outcome == OutcomeChanged) class_changed[kind]++;
      if (outcome == OutcomeChanged && record_key()) class_key[kind]++;
      if (directed_mode) check_directed(outcome);
      if (outcome == OutcomeHung) class_hung[kind]++;
      if (forbidden_hits != 0) begin
        class_forbidden[kind]++;
        if (reports < int'(MaxReports)) begin
          string place;
          place = $sformatf("%s of %s from cycle %0d", kind_name(kind), FaultName[fault_index],
                            start_cycle);
          place = {place, " (", step_name(gold_bench[start_cycle].step), ")"};
          $display("FORBIDDEN class %s, %s: %s", class_name, place, forbidden_note);
        end
        reports++;
      end
    end

    if (!(directed_mode ? advance_directed() : advance())) begin
      print_class();
      class_index++;
      if (class_index == classes) begin
        finish_campaign();
        phase = PhaseDone;
        return;
      end
      new_class = 1'b1;
    end

    // a hung run leaves the unit anywhere, so it is reset before the next run
    if (hung_run) begin
      idle_inputs();
      rst_n <= 1'b0;
      phase = PhaseHungReset;
    end else begin
      next_run = 1'b1;
    end
  endtask

  // The campaign runs in the clock edges. The bench reads the outputs of the unit before each
  // edge and applies the inputs of the next cycle with the edge, so the unit is evaluated once a
  // cycle.
  always @(posedge clk) begin
    logic run_done;
    logic apply;
    run_done = 1'b0;
    apply = 1'b0;
    new_class = 1'b0;
    next_run = 1'b0;
    case (phase)
      PhaseStart: begin
        class_index = 0;
        new_class = 1'b1;
        next_run = 1'b1;
      end
      PhaseHungReset: begin
        rst_n <= 1'b1;
        next_run = 1'b1;
      end
      PhaseReset: begin
        rst_n <= 1'b1;
        bench = '0;
        bench.step = StepClear;
        cycle = 0;
        phase = PhaseRun;
        apply = 1'b1;
      end
      PhaseLoad: begin
        fault_load <= 1'b0;
        bench = gold_bench[start_cycle];
        cycle = start_cycle;
        check_load = 1'b1;
        phase = PhaseRun;
        apply = 1'b1;
      end
      PhaseRun: begin
        if (check_load && fault_state_out != loaded_state) begin
          $fatal(1, "class %s: the state load at cycle %0d did not reach every register bit",
                 class_name, start_cycle);
        end
        check_load = 1'b0;

        // A faulty run stops where the rest of it is known: back in the fault-free state with a
        // stuck bit that keeps its fault-free value from there on, or in the state from which the
        // same fault at a later cycle was run. The raw value of a stuck register bit is not
        // compared, because nothing but the bench reads it.
        if (golden) begin
          gold_state[cycle] = fault_state_out;
          gold_bench[cycle] = bench;
        end else if (kind != FaultNone && cycle < gold_cycles && bench == gold_bench[cycle]) begin
          logic [FaultBits-1:0] difference;
          difference = fault_state_out ^ gold_state[cycle];
          if (kind != FaultFlip) difference[fault_index] = 1'b0;
          if (difference == '0 && quiet_from(kind, fault_index) <= cycle) begin
            stop_cycle = cycle;
            stop_later = 1'b0;
            stopped_early++;
          end else if (cycle > start_cycle && later_valid[cycle]) begin
            if (kind == FaultFlip) difference[fault_index] = ~difference[fault_index];
            if (difference == '0) begin
              stop_cycle = cycle;
              stop_later = 1'b1;
              stopped_later++;
            end
          end
        end

        if (stop_cycle >= 0) begin
          run_done = 1'b1;
        end else begin
          observe(cycle);
          cycle++;
          simulated_cycles++;
          run_done = bench.step == StepEnd || cycle >= bound;
          apply = !run_done;
        end
      end
      default: ;
    endcase

    if (run_done) end_run();
    if (new_class) setup_class(class_index);
    if (next_run) begin_run();
    if (apply) drive(cycle);
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    errors = 0;
    reports = 0;
    fault_free_runs = 0;
    stopped_early = 0;
    stopped_later = 0;
    simulated_cycles = 0;
    for (int k = 0; k < int'(FaultKinds); k++) begin
      injected[k] = 0;
      changed[k] = 0;
      hung[k] = 0;
      forbidden_runs[k] = 0;
    end
    if (!$value$plusargs("l=%d", l_bits)) l_bits = 120;
    if (!$value$plusargs("n=%d", n_bits)) n_bits = 100;
    if (!$value$plusargs("shard=%d", shard)) shard = 0;
    if (!$value$plusargs("shards=%d", shards)) shards = 1;
    if (!$value$plusargs("only=%d", only_index)) only_index = -1;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 1'b0;
    if (!$value$plusargs("directed=%d", directed_mode)) directed_mode = 1'b0;
    vector_words[0] = (l_bits + WordW - 1) / WordW;
    vector_words[1] = (n_bits + WordW - 1) / WordW;
    vector_bytes[0] = (l_bits + 7) / 8;
    vector_bytes[1] = (n_bits + 7) / 8;
    if (vector_words[0] > MaxVecWords || vector_words[1] > MaxVecWords || shard >= shards ||
        l_bits == 0 || n_bits == 0) begin
      $fatal(1, "sizes l=%0d n=%0d or shard %0d of %0d out of range", l_bits, n_bits, shard,
             shards);
    end
    classes = int'(vector_words[0] + vector_words[1]) + 1;

    param = '0;
    param.l = l_bits;
    param.n = n_bits;
    param.l_words = vector_words[0];
    param.m = vector_words[1];
    ctx = JobCtx;
    wr_ready = 1'b1;
    key_ready = 1'b1;
    prng_valid = 1'b1;
    scratch_strm0 = '0;
    scratch_strm1 = '0;
    rst_n = 1'b0;
    fault_load = 1'b0;
    fault_state_in = '0;
    fault_stuck = '0;
    fault_value = '0;
    phase = PhaseStart;
    $display("campaign: %0d register bits (netlist %0d), l=%0d n=%0d, shard %0d of %0d", FaultBits,
             NetlistBits, l_bits, n_bits, shard, shards);
  end

endmodule
