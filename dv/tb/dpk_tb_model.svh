`ifdef DPK_MODEL
  // the model returns 0 once it has run the job
  import "DPI-C" function int dpk_model_run_job(
    input  int unsigned     ctx,
    input  longint unsigned desc[16],
    input  longint unsigned param[16],
    input  longint unsigned image_addr[],
    input  longint unsigned image_data[],
    input  longint unsigned entropy[],
    output longint unsigned write_addr[],
    output longint unsigned write_data[],
    output int unsigned     write_strb[],
    output int unsigned     write_count,
    output longint unsigned cpl[2],
    output longint unsigned key_words[8],
    output int unsigned     key_count
  );

  // ring position, window and entropy cutoff of the next job the model runs
  import "DPI-C" function void dpk_model_setup(
    input int unsigned desc_index,
    input int unsigned win_base,
    input int unsigned win_end,
    input int unsigned entropy_cutoff
  );

`include "dpk_tb_model_twin.svh"
`endif
