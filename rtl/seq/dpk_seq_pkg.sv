package dpk_seq_pkg;

  import dpk_pkg::*;

  localparam int unsigned PcW = 6;
  localparam int unsigned ZeroSweepWords = 1024;
  localparam int unsigned ResetSweepWords = 2048;
  localparam int unsigned ClearCycles = 4;

  // stream sources named by a step
  typedef enum logic [2:0] {
    SrcNone    = 3'd0,
    SrcScratch = 3'd1,
    SrcDma     = 3'd2,
    SrcKeccak  = 3'd3,
    SrcDraw    = 3'd4,
    SrcAcc     = 3'd5,
    SrcCt      = 3'd6,
    SrcEncoder = 3'd7
  } dpk_src_e;

  // which share domains a ram reader passes on
  typedef enum logic [1:0] {
    PassBoth   = 2'd0,
    PassShare0 = 2'd1,
    PassShare1 = 2'd2,
    PassRecomb = 2'd3
  } dpk_pass_e;

  // byte lengths taken from the job
  typedef enum logic [2:0] {
    LenNone  = 3'd0,
    LenSeed  = 3'd1,
    LenSeed2 = 3'd2,
    LenDense = 3'd3,
    LenEk    = 3'd4,
    LenTrunc = 3'd5,
    LenSalt  = 3'd6,
    LenMsg   = 3'd7
  } dpk_len_e;

  typedef enum logic [2:0] {
    DomG   = 3'd0,
    DomH   = 3'd1,
    DomI   = 3'd2,
    DomJ   = 3'd3,
    DomXof = 3'd4
  } dpk_dom_e;

  typedef enum logic [2:0] {
    BufEk   = 3'd0,
    BufDk0  = 3'd1,
    BufDk1  = 3'd2,
    BufCt   = 3'd3,
    BufKey0 = 3'd4,
    BufKey1 = 3'd5
  } dpk_buf_e;

  // fields moved through the byte aligner, each with its scratch or accumulator position, its
  // length and its offset in a memory buffer
  typedef enum logic [2:0] {
    FieldNone    = 3'd0,
    FieldSeedKem = 3'd1,
    FieldSigma   = 3'd2,
    FieldSeedDk  = 3'd3,
    FieldSeedEk  = 3'd4,
    FieldS       = 3'd5
  } dpk_field_e;

  // coefficient ram region bases
  typedef enum logic [1:0] {
    CoefZero    = 2'd0,
    CoefOmega   = 2'd1,
    CoefOmegaR  = 2'd2,
    CoefOmegaR2 = 2'd3
  } dpk_coef_base_e;

  typedef struct packed {
    dpk_unit_vec_t           en;
    dpk_unit_vec_t           start;
    dpk_unit_vec_t           wait_done;
    logic                    last;
    // keccak
    dpk_len_e                keccak_absorb_len;
    dpk_dom_e                keccak_dom;
    dpk_len_e                keccak_squeeze_len;
    logic                    keccak_public;
    // samplers
    dpk_samp_mode_e          samp_mode;
    logic [1:0]              samp_vectors;
    logic                    samp_weight_r;
    dpk_coef_base_e          samp_base;
    // multiplier
    dpk_coef_base_e          mul_sparse1;
    dpk_coef_base_e          mul_sparse2;
    logic                    mul_weight_r;
    logic                    mul_insert;
    // entropy draw
    dpk_len_e                draw_len;
    logic                    draw_secret;
    // dma
    logic                    dma_write;
    logic                    dma_share;
    dpk_buf_e                dma_buf;
    // routes
    dpk_field_e              field;
    dpk_src_e                absorb_src;
    dpk_src_e                scratch_src;
    dpk_src_e                dma_wr_src;
    logic                    dense_from_samp;
    logic                    dense_from_dma;
    dpk_pass_e               scratch_rd_pass;
    logic [ScratchAddrW-1:0] scratch_wr_base;
    dpk_pass_e               acc_rd_pass;
  } dpk_step_t;

  // stream agent configuration handed to dpk_route
  typedef struct packed {
    dpk_src_e                absorb_src;
    dpk_src_e                scratch_src;
    dpk_src_e                dma_wr_src;
    logic                    dense_from_samp;
    logic                    dense_from_dma;
    logic [5:0]              dense_tail;
    logic                    dma_rd_share;
    logic                    coef_to_mul;
    logic                    acc_to_mul;
    logic                    dense_to_mul;
    logic [ScratchAddrW-1:0] scratch_rd_base;
    logic [3:0]              scratch_rd_words;
    dpk_pass_e               scratch_rd_pass;
    logic [ScratchAddrW-1:0] scratch_wr_base;
    dpk_pass_e               acc_rd_pass;
    logic [WordCountW-1:0]   acc_rd_words;
    logic [MaxLanes-1:0]     lanes;
    logic [2:0]              align_in_offset;
    logic [2:0]              align_out_offset;
    logic [ByteLenW-1:0]     align_bytes;
  } dpk_route_cfg_t;

endpackage
