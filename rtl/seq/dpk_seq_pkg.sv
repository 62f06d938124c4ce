package dpk_seq_pkg;

  import dpk_pkg::*;

  localparam int unsigned PcW = 6;
  localparam int unsigned ZeroSweepWords = 1024;
  localparam int unsigned ResetSweepWords = 2048;
  localparam int unsigned ClearCycles = 4;

  // scratch slots that differ between the operations. Encapsulation puts the 64 bytes of G at the
  // seed_KEM and sigma slots, which it never uses. Decapsulation keeps sigma for J, so seed_ek moves
  // to the seed_KEM slot. Its keys go from the squeeze into dpk_cmp, and only theta' of G lands in
  // the scratch, on the words that encapsulation gives seed_ek.
  localparam logic [ScratchAddrW-1:0] SlotEncapsKey = 5'd0;
  localparam logic [ScratchAddrW-1:0] SlotEncapsTheta = 5'd4;
  localparam logic [ScratchAddrW-1:0] SlotDecapsSeedEk = 5'd0;
  localparam logic [ScratchAddrW-1:0] SlotDecapsTheta = 5'd12;
  // the standard's key schedule squeezes seed_PKE and then sigma into words that key generation
  // leaves unused
  localparam logic [ScratchAddrW-1:0] SlotKeygenSeedPke = 5'd16;

  // longest run of steps that a job passes over
  localparam int unsigned MaxSkip = 5;

  // squeeze words that a key register of dpk_cmp takes
  localparam int unsigned CmpKeyWords = KeyW / WordW;
  localparam int unsigned CmpKeyCountW = $clog2(CmpKeyWords + 1);

  // stream sources named by a step
  typedef enum logic [3:0] {
    SrcNone    = 4'd0,
    SrcScratch = 4'd1,
    SrcDma     = 4'd2,
    SrcKeccak  = 4'd3,
    SrcDraw    = 4'd4,
    SrcAcc     = 4'd5,
    SrcCt      = 4'd6,
    SrcRs      = 4'd7,
    SrcCmp     = 4'd8
  } dpk_src_e;

  // which share domains a ram reader passes on
  typedef enum logic [1:0] {
    PassBoth   = 2'd0,
    PassShare0 = 2'd1,
    PassShare1 = 2'd2,
    PassRecomb = 2'd3
  } dpk_pass_e;

  // byte lengths taken from the job
  typedef enum logic [3:0] {
    LenNone      = 4'd0,
    LenSeed      = 4'd1,
    LenSeed2     = 4'd2,
    LenDense     = 4'd3,
    LenEk        = 4'd4,
    LenTrunc     = 4'd5,
    LenSalt      = 4'd6,
    LenMsg       = 4'd7,
    LenHash      = 4'd8,
    LenHash2     = 4'd9,
    LenInH       = 4'd10,
    LenInG       = 4'd11,
    LenInJ       = 4'd12,
    LenSigma     = 4'd13,
    LenSeedSigma = 4'd14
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
    BufKey1 = 3'd5,
    BufSupp = 3'd6
  } dpk_buf_e;

  // fields moved through the byte aligner, each with its scratch or accumulator position, its
  // length and its offset in a memory buffer
  typedef enum logic [3:0] {
    FieldNone    = 4'd0,
    FieldSeedKem = 4'd1,
    FieldSigma   = 4'd2,
    FieldSeedDk  = 4'd3,
    FieldSeedEk  = 4'd4,
    FieldS       = 4'd5,
    FieldU       = 4'd6,
    FieldV       = 4'd7,
    FieldSalt    = 4'd8,
    FieldHashEk  = 4'd9,
    FieldMsg     = 4'd10,
    FieldTheta   = 4'd11,
    FieldKey     = 4'd12,
    FieldCt      = 4'd14,
    FieldSeedPke = 4'd15
  } dpk_field_e;

  // a step runs for every job, or only when the descriptor asks for that key delivery
  typedef enum logic [1:0] {
    KeyAlways = 2'd0,
    KeyToMem  = 2'd1,
    KeyToPort = 2'd2
  } dpk_key_cond_e;

  // a step that only some jobs run, by where the job's random inputs come from and by its key
  // schedule. Unlike a skipped key delivery, a step whose condition fails takes no cycle.
  typedef enum logic [2:0] {
    CondAlways        = 3'd0,
    CondDrawn         = 3'd1,
    CondDrawnSigma    = 3'd2,
    CondSupplied      = 3'd3,
    CondSuppliedSigma = 3'd4,
    CondKsStd         = 3'd5
  } dpk_job_cond_e;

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
    dpk_unit_vec_t           clear;
    logic                    zeroize;
    logic                    last;
    // keccak
    dpk_len_e                keccak_absorb_len;
    dpk_dom_e                keccak_dom;
    dpk_len_e                keccak_squeeze_len;
    logic                    keccak_public;
    logic                    keccak_keep;
    // samplers
    dpk_samp_mode_e          samp_mode;
    // decoders and encoders
    dpk_rm_mode_e            rm_mode;
    dpk_rs_mode_e            rs_mode;
    dpk_cmp_mode_e           cmp_mode;
    dpk_cmp_pass_e           cmp_pass;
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
    dpk_key_cond_e           key_cond;
    dpk_job_cond_e           job_cond;
    logic                    after_zero;
    // routes
    dpk_field_e              field;
    logic                    field_by_order;
    logic [2:0]              field_position;
    logic                    ek_read;
    dpk_src_e                absorb_src;
    dpk_src_e                scratch_src;
    dpk_src_e                dma_wr_src;
    logic                    dense_from_samp;
    logic                    dense_from_dma;
    logic                    dense_from_ct;
    logic                    acc_xor;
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
    logic                    dense_from_ct;
    logic                    ct_from_dma;
    logic                    acc_xor;
    logic                    acc_to_cmp;
    logic                    ct_to_cmp;
    logic                    keccak_to_cmp;
    logic                    scratch_to_cmp;
    logic [CtAddrW-1:0]      ct_rd_base;
    logic [CtAddrW:0]        ct_rd_words;
    logic [5:0]              dense_tail;
    logic                    dma_share;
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
    logic                    scratch_to_rs;
  } dpk_route_cfg_t;

  // commands of a step, registered in the sequencer
  typedef struct packed {
    dpk_keccak_cmd_t keccak;
    dpk_samp_cmd_t   samp;
    dpk_mul_cmd_t    mul;
    dpk_rm_cmd_t     rm;
    dpk_rs_cmd_t     rs;
    dpk_cmp_cmd_t    cmp;
    dpk_draw_cmd_t   draw;
    dpk_dma_cmd_t    dma;
    dpk_route_cfg_t  route;
  } dpk_seq_cmd_t;

endpackage
