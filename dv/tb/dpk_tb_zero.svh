`ifndef DPK_NETLIST
  // secret RAMs by the storage names given for verification
  typedef logic [255:0] kg_ram_word_t;

  localparam int unsigned KgSecretRams = 6;
  localparam int unsigned KgReportWords = 4;
  localparam int unsigned KgSampleCycles = 256;

  function automatic string kg_ram_name(int unsigned ram);
    string names[KgSecretRams] = '{"u_coef0", "u_coef1", "u_acc0", "u_acc1", "u_scratch0",
                                   "u_scratch1"};
    return names[ram];
  endfunction

  function automatic int unsigned kg_ram_depth(int unsigned ram);
    return ram < 2 ? CoefDepth : ram < 4 ? AccDepth : ScratchDepth;
  endfunction

  function automatic kg_ram_word_t kg_acc_word(int unsigned share, int unsigned a);
    int unsigned row;
    row = a % 64;
    case (16 * share + a / 64)
      0: return dut.u_acc0.g_banked.g_bank[0].u_macro.mem[row];
      1: return dut.u_acc0.g_banked.g_bank[1].u_macro.mem[row];
      2: return dut.u_acc0.g_banked.g_bank[2].u_macro.mem[row];
      3: return dut.u_acc0.g_banked.g_bank[3].u_macro.mem[row];
      4: return dut.u_acc0.g_banked.g_bank[4].u_macro.mem[row];
      5: return dut.u_acc0.g_banked.g_bank[5].u_macro.mem[row];
      6: return dut.u_acc0.g_banked.g_bank[6].u_macro.mem[row];
      7: return dut.u_acc0.g_banked.g_bank[7].u_macro.mem[row];
      8: return dut.u_acc0.g_banked.g_bank[8].u_macro.mem[row];
      9: return dut.u_acc0.g_banked.g_bank[9].u_macro.mem[row];
      10: return dut.u_acc0.g_banked.g_bank[10].u_macro.mem[row];
      11: return dut.u_acc0.g_banked.g_bank[11].u_macro.mem[row];
      12: return dut.u_acc0.g_banked.g_bank[12].u_macro.mem[row];
      13: return dut.u_acc0.g_banked.g_bank[13].u_macro.mem[row];
      14: return dut.u_acc0.g_banked.g_bank[14].u_macro.mem[row];
      15: return dut.u_acc0.g_banked.g_bank[15].u_macro.mem[row];
      16: return dut.u_acc1.g_banked.g_bank[0].u_macro.mem[row];
      17: return dut.u_acc1.g_banked.g_bank[1].u_macro.mem[row];
      18: return dut.u_acc1.g_banked.g_bank[2].u_macro.mem[row];
      19: return dut.u_acc1.g_banked.g_bank[3].u_macro.mem[row];
      20: return dut.u_acc1.g_banked.g_bank[4].u_macro.mem[row];
      21: return dut.u_acc1.g_banked.g_bank[5].u_macro.mem[row];
      22: return dut.u_acc1.g_banked.g_bank[6].u_macro.mem[row];
      23: return dut.u_acc1.g_banked.g_bank[7].u_macro.mem[row];
      24: return dut.u_acc1.g_banked.g_bank[8].u_macro.mem[row];
      25: return dut.u_acc1.g_banked.g_bank[9].u_macro.mem[row];
      26: return dut.u_acc1.g_banked.g_bank[10].u_macro.mem[row];
      27: return dut.u_acc1.g_banked.g_bank[11].u_macro.mem[row];
      28: return dut.u_acc1.g_banked.g_bank[12].u_macro.mem[row];
      29: return dut.u_acc1.g_banked.g_bank[13].u_macro.mem[row];
      30: return dut.u_acc1.g_banked.g_bank[14].u_macro.mem[row];
      default: return dut.u_acc1.g_banked.g_bank[15].u_macro.mem[row];
    endcase
  endfunction

  function automatic kg_ram_word_t kg_ram_word(int unsigned ram, int unsigned a);
    case (ram)
      0: return {dut.u_coef0.g_sliced.g_slice[1].u_macro.mem[a],
                 dut.u_coef0.g_sliced.g_slice[0].u_macro.mem[a]};
      1: return {dut.u_coef1.g_sliced.g_slice[1].u_macro.mem[a],
                 dut.u_coef1.g_sliced.g_slice[0].u_macro.mem[a]};
      2: return kg_acc_word(0, a);
      3: return kg_acc_word(1, a);
      4: return dut.u_scratch0.g_flops.mem_q[a];
      default: return dut.u_scratch1.g_flops.mem_q[a];
    endcase
  endfunction

  function automatic kg_ram_word_t kg_ram_read_data(int unsigned ram);
    case (ram)
      0: return dut.u_coef0.rdata_o;
      1: return dut.u_coef1.rdata_o;
      2: return dut.u_acc0.rd_data_o;
      3: return dut.u_acc1.rd_data_o;
      4: return dut.u_scratch0.rdata_o;
      default: return dut.u_scratch1.rdata_o;
    endcase
  endfunction

  // a wider word would be cut and its upper bits never checked
  initial begin
    if ($bits(dut.u_coef0.g_sliced.g_slice[0].u_macro.mem[0]) != 8
        || $bits(dut.u_coef0.g_sliced.g_slice[1].u_macro.mem[0]) != 8
        || $bits(dut.u_acc0.g_banked.g_bank[0].u_macro.mem[0]) > $bits(kg_ram_word_t)
        || $bits(dut.u_scratch0.g_flops.mem_q[0]) > $bits(kg_ram_word_t)
        || $bits(dut.u_acc0.rd_data_o) > $bits(kg_ram_word_t)
        || $bits(dut.u_scratch0.rdata_o) > $bits(kg_ram_word_t))
      fail("secret RAM words do not have the widths the zero check reads");
  end

  // every word and the read data at zero
  function automatic void kg_expect_zero(input string when);
    kg_ram_word_t word;
    int unsigned found;
    for (int unsigned ram = 0; ram < KgSecretRams; ram++) begin
      found = 0;
      for (int unsigned a = 0; a < kg_ram_depth(ram); a++) begin
        word = kg_ram_word(ram, a);
        if (word !== '0) begin
          found++;
          if (found <= KgReportWords)
            fail($sformatf("%s: %s word %0d holds 0x%0h", when, kg_ram_name(ram), a, word));
        end
      end
      if (found > KgReportWords)
        fail($sformatf("%s: %s holds %0d nonzero words in all", when, kg_ram_name(ram), found));
      word = kg_ram_read_data(ram);
      if (word !== '0)
        fail($sformatf("%s: %s read data is 0x%0h", when, kg_ram_name(ram), word));
    end
    // staged shares and result copy, by the ports of the bound gate checker
    for (int unsigned lane = 0; lane < MaxLanes; lane++)
      for (int unsigned share = 0; share < 2; share++)
        if (dut.u_mul.u_prep.u_gate_chk.share_q[lane][share] !== '0)
          fail($sformatf("%s: staged share %0d of lane %0d holds 0x%0h", when, share, lane,
                         dut.u_mul.u_prep.u_gate_chk.share_q[lane][share]));
    if (dut.u_mul.u_prep.u_gate_chk.result_q !== '0)
      fail($sformatf("%s: multiplier result copy holds 0x%0h", when,
                     dut.u_mul.u_prep.u_gate_chk.result_q));
  endfunction

  // known nonzero words, with the count of each RAM
  function automatic int unsigned kg_secret_words(output string counts);
    kg_ram_word_t word;
    int unsigned found;
    int unsigned total;
    counts = "";
    total = 0;
    for (int unsigned ram = 0; ram < KgSecretRams; ram++) begin
      found = 0;
      for (int unsigned a = 0; a < kg_ram_depth(ram); a++) begin
        word = kg_ram_word(ram, a);
        if (!$isunknown(word) && word != 0) found++;
      end
      counts = {counts, $sformatf(" %s %0d", kg_ram_name(ram), found)};
      total += found;
    end
    return total;
  endfunction

  // zero check at each record's write response, found by counting ID 0 bursts because the
  // responses of one ID return in order; the DMA's split share read buffers are counted there too
  longint unsigned kg_zero_bursts[$];
  bit kg_zero_checked[longint unsigned];
  int unsigned kg_read_buffer_words[longint unsigned];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kg_zero_bursts.delete();
    end else begin
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == 0 && kg_zero_bursts.size() != 0) begin
        longint unsigned addr;
        addr = kg_zero_bursts.pop_front();
        if (kg_is_cpl_slot(addr)) begin
          kg_expect_zero($sformatf("record at 0x%08h written in cycle %0d", addr, cycle));
          kg_zero_checked[addr] = 1'b1;
          kg_read_buffer_words[addr] = dut.u_dma.u_dma_chk.zero_left;
        end
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == 0)
        kg_zero_bursts.push_back(m_axi_awaddr);
    end
  end

  function automatic void kg_expect_zero_checked(input longint unsigned addr);
    if (!kg_zero_checked.exists(addr))
      fail($sformatf("RAMs not checked at the write of the record at 0x%08h", addr));
    kg_zero_checked.delete(addr);
  endfunction

  // the read buffers held nothing once the record at addr was written, the count dropped unread
  // where check is clear
  function automatic void kg_expect_read_buffers_zero(input longint unsigned addr,
                                                      input string what, input bit check = 1'b1);
    if (check && !kg_read_buffer_words.exists(addr))
      fail($sformatf("%s: read buffers not looked at when the record at 0x%08h was written", what,
                     addr));
    else if (check && kg_read_buffer_words[addr] != 0)
      fail($sformatf("%s: %0d words of the DMA's read buffers not zero at the record", what,
                     kg_read_buffer_words[addr]));
    kg_read_buffer_words.delete(addr);
  endfunction

  // secret words counted through the sweep, to show that the zero check can fail
  bit kg_sweep_sampling = 1'b0;
  longint unsigned kg_sample_cycle[$];
  int unsigned kg_sample_words[$];
  string kg_sample_counts[$];

  always @(posedge clk) begin
    if (kg_sweep_sampling && dut.seq_all_unit_en[UnitMul] === 1'b1
        && cycle % KgSampleCycles == 0) begin
      string counts;
      kg_sample_words.push_back(kg_secret_words(counts));
      kg_sample_counts.push_back(counts);
      kg_sample_cycle.push_back(cycle);
    end
  end

  // sample nearest the middle of the job's sweep
  function automatic void kg_expect_secret_in_sweep(input kg_record_t rec, input string what);
    longint unsigned middle;
    longint unsigned distance;
    longint unsigned best_distance;
    int best;
    middle = (rec.sweep_first + rec.sweep_last) / 2;
    best = -1;
    best_distance = 0;
    foreach (kg_sample_cycle[i]) begin
      if (kg_sample_cycle[i] <= rec.sweep_first || kg_sample_cycle[i] >= rec.sweep_last) continue;
      distance = kg_sample_cycle[i] > middle ? kg_sample_cycle[i] - middle
                                             : middle - kg_sample_cycle[i];
      if (best < 0 || distance < best_distance) begin
        best = i;
        best_distance = distance;
      end
    end
    if (best < 0) begin
      fail($sformatf("%s: no RAM sample inside the sweep (cycles %0d to %0d)", what,
                     rec.sweep_first, rec.sweep_last));
    end else begin
      $display("%s: sweep in cycles %0d to %0d, in cycle %0d nonzero words%s", what,
               rec.sweep_first, rec.sweep_last, kg_sample_cycle[best], kg_sample_counts[best]);
      if (kg_sample_words[best] == 0)
        fail($sformatf("%s: no secret RAM word nonzero in cycle %0d of the sweep", what,
                       kg_sample_cycle[best]));
    end
    kg_sample_cycle.delete();
    kg_sample_words.delete();
    kg_sample_counts.delete();
  endfunction
`else
  // a netlist keeps no RAM words or unit enables by these names, so a netlist run leaves the zero
  // check out and fails any test that reads RAM contents
  bit kg_sweep_sampling = 1'b0;

  function automatic void kg_expect_zero(input string when);
    fail($sformatf("%s: RAM contents are not visible in a netlist", when));
  endfunction

  function automatic int unsigned kg_secret_words(output string counts);
    counts = "";
    fail("RAM contents are not visible in a netlist");
    return 0;
  endfunction

  function automatic void kg_expect_zero_checked(input longint unsigned addr);
  endfunction

  function automatic void kg_expect_read_buffers_zero(input longint unsigned addr,
                                                      input string what, input bit check = 1'b1);
    if (check) fail($sformatf("%s: the read buffers are not visible in a netlist", what));
  endfunction

  function automatic void kg_expect_secret_in_sweep(input kg_record_t rec, input string what);
    fail($sformatf("%s: RAM contents are not visible in a netlist", what));
  endfunction
`endif
