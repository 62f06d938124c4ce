module dpk_model_dpi_tb;

  `include "dpk_tb_model.svh"

  typedef longint unsigned word_t;

  int unsigned failures;
  int unsigned compared;

  function automatic void check(bit ok, string what);
    compared++;
    if (!ok) begin
      failures++;
      $display("FAIL %s", what);
    end
  endfunction

  // one job of the case file, compared field by field
  task automatic run_case(int fd, string name);
    string tag;
    int unsigned ctx;
    int unsigned desc_index;
    int unsigned win_base;
    int unsigned win_end;
    int unsigned cutoff;
    int unsigned ka;
    bit ka_given;
    int unsigned expect_count;
    int unsigned expect_keys;
    word_t desc[16];
    word_t param[16];
    word_t image_addr[$];
    word_t image_data[$];
    word_t entropy_q[$];
    word_t expect_addr[$];
    word_t expect_data[$];
    int unsigned expect_strb[$];
    word_t expect_cpl[2];
    word_t expect_key[8];
    word_t image_addr_a[];
    word_t image_data_a[];
    word_t entropy_a[];
    word_t write_addr[];
    word_t write_data[];
    int unsigned write_strb[];
    word_t cpl[2];
    word_t key_words[8];
    word_t got[word_t];
    int unsigned got_strb[word_t];
    word_t share1[word_t];
    word_t split_addr[];
    word_t split_data[];
    int unsigned split_strb[];
    int unsigned split_kind[];
    int unsigned split_count;
    int unsigned public_count;
    int unsigned share0_count;
    int unsigned write_count;
    int unsigned key_count;
    int result;
    int index;
    int unsigned s;
    word_t a;
    word_t d;
    word_t dk_bytes;

    forever begin
      void'($fscanf(fd, "%s", tag));
      case (tag)
        "ctx": void'($fscanf(fd, "%d %d", ctx, desc_index));
        "window": void'($fscanf(fd, "%h %h %d", win_base, win_end, cutoff));
        "ka": begin
          void'($fscanf(fd, "%d", ka));
          ka_given = 1'b1;
        end
        "desc": begin
          void'($fscanf(fd, "%d %h", index, d));
          desc[index] = d;
        end
        "param": begin
          void'($fscanf(fd, "%d %h", index, d));
          param[index] = d;
        end
        "image": begin
          void'($fscanf(fd, "%h %h", a, d));
          image_addr.push_back(a);
          image_data.push_back(d);
        end
        "entropy": begin
          void'($fscanf(fd, "%h", d));
          entropy_q.push_back(d);
        end
        "write": begin
          void'($fscanf(fd, "%h %h %h", a, d, s));
          expect_addr.push_back(a);
          expect_data.push_back(d);
          expect_strb.push_back(s);
        end
        "cpl": void'($fscanf(fd, "%h %h", expect_cpl[0], expect_cpl[1]));
        "keys": begin
          void'($fscanf(fd, "%d", expect_keys));
          for (int i = 0; i < 8; i++) void'($fscanf(fd, "%h", expect_key[i]));
        end
        "end": break;
        default: $fatal(1, "unknown tag %s in case %s", tag, name);
      endcase
    end

    image_addr_a = new[image_addr.size()];
    image_data_a = new[image_data.size()];
    entropy_a = new[entropy_q.size()];
    foreach (image_addr[i]) image_addr_a[i] = image_addr[i];
    foreach (image_data[i]) image_data_a[i] = image_data[i];
    foreach (entropy_q[i]) entropy_a[i] = entropy_q[i];
    write_addr = new[4096];
    write_data = new[4096];
    write_strb = new[4096];

    dpk_model_setup(desc_index, win_base, win_end, cutoff);
    if (ka_given) dpk_model_setup_ka(ka);
    result = dpk_model_run_job(ctx, desc, param, image_addr_a, image_data_a, entropy_a, write_addr,
                               write_data, write_strb, write_count, cpl, key_words, key_count);

    check(result == 0, $sformatf("%s: model returned %0d", name, result));
    check(write_count == expect_addr.size(),
          $sformatf("%s: %0d writes, expected %0d", name, write_count, expect_addr.size()));
    for (int unsigned i = 0; i < write_count && i < write_addr.size(); i++) begin
      got[write_addr[i]] = write_data[i];
      got_strb[write_addr[i]] = write_strb[i];
    end
    foreach (expect_addr[i])
      check(got.exists(expect_addr[i]) && got[expect_addr[i]] == expect_data[i]
            && got_strb[expect_addr[i]] == expect_strb[i],
            $sformatf("%s: word at %h, expected %h strobe %h", name, expect_addr[i],
                      expect_data[i], expect_strb[i]));
    // both shares, paired by their offset in the buffers of the descriptor
    split_addr = new[4096];
    split_data = new[4096];
    split_strb = new[4096];
    split_kind = new[4096];
    result = dpk_model_last_writes(split_addr, split_data, split_strb, split_kind, split_count);
    dk_bytes = param[14] >> 48;
    check(result == 0, $sformatf("%s: share view returned %0d", name, result));
    public_count = 0;
    share0_count = 0;
    for (int unsigned i = 0; i < split_count; i++)
      if (split_kind[i] == 2) share1[split_addr[i]] = split_data[i];
    for (int unsigned i = 0; i < split_count; i++) begin
      word_t partner;
      case (split_kind[i])
        0: begin
          public_count++;
          check(got.exists(split_addr[i]) && got[split_addr[i]] == split_data[i]
                && got_strb[split_addr[i]] == split_strb[i],
                $sformatf("%s: public word at %h differs between the views", name, split_addr[i]));
        end
        1: begin
          share0_count++;
          if (split_addr[i] - desc[3] < dk_bytes) partner = desc[4] + (split_addr[i] - desc[3]);
          else partner = desc[7] + (split_addr[i] - desc[6]);
          check(share1.exists(partner) && got.exists(split_addr[i]) &&
                (split_data[i] ^ share1[partner]) == got[split_addr[i]],
                $sformatf("%s: shares at %h and %h", name, split_addr[i], partner));
        end
        2: ;
        default: check(1'b0, $sformatf("%s: write kind %0d", name, split_kind[i]));
      endcase
    end
    check(share1.size() == share0_count && public_count + share0_count == write_count,
          $sformatf("%s: %0d public, %0d share 0 and %0d share 1 words for %0d folded", name,
                    public_count, share0_count, share1.size(), write_count));

    check(cpl[0] == expect_cpl[0] && cpl[1] == expect_cpl[1],
          $sformatf("%s: record %h %h, expected %h %h", name, cpl[0], cpl[1], expect_cpl[0],
                    expect_cpl[1]));
    check(key_count == expect_keys, $sformatf("%s: %0d key beats, expected %0d", name, key_count,
                                               expect_keys));
    for (int i = 0; i < 4; i++)
      check((key_words[i] ^ key_words[i+4]) == (expect_key[i] ^ expect_key[i+4]),
            $sformatf("%s: key word %0d", name, i));
  endtask

  initial begin
    string path;
    string name;
    int fd;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases file");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read %s", path);
    while ($fscanf(fd, "%s", name) == 1) run_case(fd, name);
    $fclose(fd);
    if (compared == 0) $fatal(1, "no case ran");
    if (failures == 0) $display("PASS model over DPI, %0d checks", compared);
    else $display("FAIL model over DPI, %0d of %0d checks", failures, compared);
    $finish;
  end

endmodule
