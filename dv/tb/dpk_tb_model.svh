`ifdef DPK_MODEL
  // arrays cross one word per call, because open arrays do not build in Verilator
  import "DPI-C" function void dpk_model_clear();

  import "DPI-C" function int dpk_model_put_image(
    input longint unsigned addr,
    input longint unsigned data
  );

  import "DPI-C" function int dpk_model_put_entropy(input longint unsigned word);

  // the model returns 0 once it has run the job
  import "DPI-C" function int dpk_model_start(
    input  int unsigned     ctx,
    input  longint unsigned desc[16],
    input  longint unsigned param[16],
    input  int unsigned     capacity,
    output int unsigned     write_count,
    output longint unsigned cpl[2],
    output longint unsigned key_words[8],
    output int unsigned     key_count
  );

  import "DPI-C" function int dpk_model_get_write(
    input  int unsigned     index,
    output longint unsigned addr,
    output longint unsigned data,
    output int unsigned     strb
  );

  import "DPI-C" function int unsigned dpk_model_last_count();

  import "DPI-C" function int dpk_model_get_last_write(
    input  int unsigned     index,
    output longint unsigned addr,
    output longint unsigned data,
    output int unsigned     strb,
    output int unsigned     kind
  );

  // ring position, window and entropy cutoff of the next job the model runs
  import "DPI-C" function void dpk_model_setup(
    input int unsigned desc_index,
    input int unsigned win_base,
    input int unsigned win_end,
    input int unsigned entropy_cutoff
  );

  import "DPI-C" function void dpk_model_setup_ka(input int unsigned enabled);

  // one job, at most as many folded writes as write_addr holds on entry
  function automatic int dpk_model_run_job(
    input int unsigned ctx,
    input longint unsigned desc[16],
    input longint unsigned param[16],
    input longint unsigned image_addr[],
    input longint unsigned image_data[],
    input longint unsigned entropy[],
    inout longint unsigned write_addr[],
    inout longint unsigned write_data[],
    inout int unsigned write_strb[],
    output int unsigned write_count,
    output longint unsigned cpl[2],
    output longint unsigned key_words[8],
    output int unsigned key_count
  );
    int result;
    int unsigned capacity;
    capacity = write_addr.size();
    write_count = 0;
    key_count = 0;
    dpk_model_clear();
    if (image_data.size() != image_addr.size() || write_data.size() < capacity
        || write_strb.size() < capacity) begin
      // the model still takes its setup, so the next job starts clean
      result = dpk_model_start(16, desc, param, 0, write_count, cpl, key_words, key_count);
      return 1;
    end
    foreach (image_addr[i]) void'(dpk_model_put_image(image_addr[i], image_data[i]));
    foreach (entropy[i]) void'(dpk_model_put_entropy(entropy[i]));
    result = dpk_model_start(ctx, desc, param, capacity, write_count, cpl, key_words, key_count);
    for (int unsigned i = 0; i < write_count; i++)
      void'(dpk_model_get_write(i, write_addr[i], write_data[i], write_strb[i]));
    return result;
  endfunction

  // the last job's writes with both shares, kind 0 public, 1 share 0 and 2 share 1
  function automatic int dpk_model_last_writes(
    inout longint unsigned write_addr[],
    inout longint unsigned write_data[],
    inout int unsigned write_strb[],
    inout int unsigned write_kind[],
    output int unsigned write_count
  );
    int unsigned count;
    write_count = 0;
    count = dpk_model_last_count();
    if (write_data.size() < write_addr.size() || write_strb.size() < write_addr.size()
        || write_kind.size() < write_addr.size())
      return 1;
    if (count > write_addr.size()) return 4;
    for (int unsigned i = 0; i < count; i++)
      void'(dpk_model_get_last_write(i, write_addr[i], write_data[i], write_strb[i],
                                     write_kind[i]));
    write_count = count;
    return 0;
  endfunction

`include "dpk_tb_model_twin.svh"
`endif
