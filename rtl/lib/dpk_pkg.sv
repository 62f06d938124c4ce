package dpk_pkg;

  // basic widths
  localparam int unsigned WordW = 64;
  localparam int unsigned StrbW = WordW / 8;
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned RegAddrW = 12;
  localparam int unsigned RegDataW = 32;
  localparam int unsigned NumCtx = 16;
  localparam int unsigned CtxW = 4;
  localparam int unsigned KeyW = 256;
  localparam int unsigned TagW = 32;
  localparam int unsigned CycleW = 32;
  localparam int unsigned ByteLenW = 16;

  // ring sizes
  localparam int unsigned NW = 16;
  localparam int unsigned NMax = 65535;
  localparam int unsigned MaxWords = 1024;
  localparam int unsigned WordAddrW = 10;
  localparam int unsigned WordCountW = 11;
  localparam int unsigned MaxLanes = 4;
  localparam int unsigned LaneW = 2;

  // internal memories
  localparam int unsigned DenseDepth = 1024;
  localparam int unsigned DenseAddrW = 10;
  localparam int unsigned AccDepth = 1024;
  localparam int unsigned AccAddrW = 10;
  localparam int unsigned CoefDepth = 512;
  localparam int unsigned CoefAddrW = 9;
  localparam int unsigned CoefW = 16;
  localparam int unsigned CtDepth = 2048;
  localparam int unsigned CtAddrW = 11;
  localparam int unsigned ScratchDepth = 32;
  localparam int unsigned ScratchAddrW = 5;

  // prng fields
  localparam int unsigned PrngInstances = 6;
  localparam int unsigned PrngRateW = 256;
  localparam int unsigned PrngStepW = PrngInstances * PrngRateW;
  localparam int unsigned PrngSeedWords = 24;
  localparam int unsigned PrngCountW = 16;
  localparam int unsigned RandKeccakW = 800;
  localparam int unsigned RandSampW = 640;
  localparam int unsigned RandMulW = 81;
  localparam int unsigned RandMulMaskW = 64;
  localparam int unsigned RandMulAuxW = 17;
  localparam int unsigned RandKeccakLsb = 0;
  localparam int unsigned RandSampLsb = RandKeccakLsb + RandKeccakW;
  localparam int unsigned RandMulLsb = RandSampLsb + RandSampW;

  // sponge
  localparam int unsigned KeccakStateW = 1600;
  localparam int unsigned ShakeRateBytes = 136;
  localparam int unsigned ShakeRateLanes = 17;

  // units under the sequencer
  typedef enum int unsigned {
    UnitDma    = 0,
    UnitPrng   = 1,
    UnitKeccak = 2,
    UnitConv   = 3,
    UnitSamp   = 4,
    UnitMul    = 5,
    UnitRm     = 6,
    UnitRs     = 7,
    UnitCmp    = 8,
    UnitRoute  = 9
  } dpk_unit_e;
  localparam int unsigned NumUnits = 10;
  typedef logic [NumUnits-1:0] dpk_unit_vec_t;

  // operations and status
  typedef enum logic [7:0] {
    OpKeygen = 8'd1,
    OpEncaps = 8'd2,
    OpDecaps = 8'd3
  } dpk_opcode_e;

  typedef enum logic [7:0] {
    StOk      = 8'd0,
    StDesc    = 8'd1,
    StParam   = 8'd2,
    StWindow  = 8'd3,
    StBus     = 8'd4,
    StEntropy = 8'd5,
    StAbort   = 8'd6,
    StAlarm   = 8'd7,
    StKey     = 8'd8
  } dpk_status_e;

  // descriptor, 16 words
  localparam int unsigned DescWords = 16;
  localparam int unsigned DescBytes = 128;
  localparam int unsigned DescWordHead = 0;
  localparam int unsigned DescWordParam = 1;
  localparam int unsigned DescWordEk = 2;
  localparam int unsigned DescWordDk0 = 3;
  localparam int unsigned DescWordDk1 = 4;
  localparam int unsigned DescWordCt = 5;
  localparam int unsigned DescWordKey0 = 6;
  localparam int unsigned DescWordKey1 = 7;
  localparam int unsigned DescWordSupp = 8;

  // descriptor head word fields
  localparam int unsigned DescOpcodeLsb = 0;
  localparam int unsigned DescFlagsLsb = 8;
  localparam int unsigned DescTagLsb = 32;
  localparam int unsigned FlagLanesLsb = 0;
  localparam int unsigned FlagHiding = 2;
  localparam int unsigned FlagKeyMem = 3;
  localparam int unsigned FlagKeyPort = 4;
  localparam int unsigned FlagSupplied = 5;

  typedef struct packed {
    dpk_opcode_e         opcode;
    logic [LaneW-1:0]    lanes_log2;
    logic                hiding;
    logic                key_mem;
    logic                key_port;
    logic                supplied;
    logic [TagW-1:0]     tag;
    logic [AxiAddrW-1:0] param_addr;
    logic [AxiAddrW-1:0] ek_addr;
    logic [AxiAddrW-1:0] dk0_addr;
    logic [AxiAddrW-1:0] dk1_addr;
    logic [AxiAddrW-1:0] ct_addr;
    logic [AxiAddrW-1:0] key0_addr;
    logic [AxiAddrW-1:0] key1_addr;
    logic [AxiAddrW-1:0] supp_addr;
  } dpk_desc_t;

  // parameter block, 16 words
  localparam int unsigned ParamWords = 16;
  localparam int unsigned ParamBytes = 128;
  localparam int unsigned GenPolyBytes = 64;
  localparam int unsigned DeltaMax = 32;
  localparam int unsigned N1Max = 128;
  localparam int unsigned SpareCoefs = 64;

  // compare passes, key registers, infective select and key delivery
  typedef enum logic [2:0] {
    CmpInit     = 3'd0,
    CmpWords    = 3'd1,
    CmpKeyBar   = 3'd2,
    CmpKeyPrime = 3'd3,
    CmpSelect   = 3'd4,
    CmpKeyWrite = 3'd5,
    CmpKeyOut   = 3'd6,
    CmpKeyLoad  = 3'd7
  } dpk_cmp_mode_e;

  typedef enum logic {
    CmpPassA = 1'b0,
    CmpPassB = 1'b1
  } dpk_cmp_pass_e;

  typedef struct packed {
    dpk_cmp_mode_e mode;
    dpk_cmp_pass_e pass;
    logic          share;
  } dpk_cmp_cmd_t;

  // byte layouts, parameter block words w12 to w15
  localparam int unsigned LayoutOffW = 16;
  localparam int unsigned HashFieldsMax = 5;
  localparam int unsigned HashFieldW = 3;
  localparam int unsigned FieldsH = 2;
  localparam int unsigned FieldsG = 3;
  localparam int unsigned FieldsJ = 5;
  localparam int unsigned SeedBytesMax = 32;
  localparam int unsigned SaltBytesMax = 16;
  localparam int unsigned CtBytesMax = 16384;

  // field codes of each hash input
  localparam logic [HashFieldW-1:0] HFieldSeedEk = 3'd0;
  localparam logic [HashFieldW-1:0] HFieldS = 3'd1;
  localparam logic [HashFieldW-1:0] GFieldHashEk = 3'd0;
  localparam logic [HashFieldW-1:0] GFieldMsg = 3'd1;
  localparam logic [HashFieldW-1:0] GFieldSalt = 3'd2;
  localparam logic [HashFieldW-1:0] JFieldHashEk = 3'd0;
  localparam logic [HashFieldW-1:0] JFieldSigma = 3'd1;
  localparam logic [HashFieldW-1:0] JFieldU = 3'd2;
  localparam logic [HashFieldW-1:0] JFieldV = 3'd3;
  localparam logic [HashFieldW-1:0] JFieldSalt = 3'd4;

  typedef struct packed {
    logic                                     dom_first;
    logic [HashFieldsMax-1:0][HashFieldW-1:0] order;
  } dpk_hash_order_t;

  typedef struct packed {
    dpk_hash_order_t       hash_h;
    dpk_hash_order_t       hash_g;
    dpk_hash_order_t       hash_j;
    logic                  dom_first_i;
    logic                  dom_first_xof;
    logic [LayoutOffW-1:0] off_seed_ek;
    logic [LayoutOffW-1:0] off_s;
    logic [LayoutOffW-1:0] ek_bytes;
    logic [5:0]            seed_bytes;
    logic [5:0]            sigma_bytes;
    logic [4:0]            salt_bytes;
    logic [LayoutOffW-1:0] off_seed_dk;
    logic [LayoutOffW-1:0] off_sigma;
    logic [LayoutOffW-1:0] off_seed_kem;
    logic [LayoutOffW-1:0] dk_bytes;
    logic [LayoutOffW-1:0] off_u;
    logic [LayoutOffW-1:0] off_v;
    logic [LayoutOffW-1:0] off_salt;
    logic [LayoutOffW-1:0] ct_bytes;
  } dpk_layout_t;

  // hash instances, one bit per hash indexed by HashSelG to HashSelXof, and the sampler rules that
  // the first-release fields cannot express. Zero everywhere keeps the first-release behavior.
  localparam int unsigned HashSels = 5;
  localparam int unsigned HashSelG = 0;
  localparam int unsigned HashSelH = 1;
  localparam int unsigned HashSelI = 2;
  localparam int unsigned HashSelJ = 3;
  localparam int unsigned HashSelXof = 4;
  localparam int unsigned Rate72Bytes = 72;
  localparam int unsigned Rate72Lanes = 9;

  typedef struct packed {
    logic [HashSels-1:0] hash_sha3;
    logic [HashSels-1:0] hash_rate72;
    logic                ks_std;
    logic                fw_be;
    logic                fw_chunk;
    logic                fwr_pad;
  } dpk_conf_t;

  typedef struct packed {
    logic [NW-1:0]             n;
    logic [WordCountW-1:0]     m;
    logic [5:0]                n_tail;
    logic [7:0]                omega;
    logic [7:0]                omega_r;
    logic [NW-1:0]             l;
    logic [WordCountW-1:0]     l_words;
    logic [23:0]               n_mu;
    logic [23:0]               threshold;
    logic [7:0]                n1;
    logic [7:0]                k;
    logic [5:0]                delta;
    logic [7:0]                rm_dup;
    logic [7:0]                field_poly;
    logic [GenPolyBytes*8-1:0] gen_poly;
    logic [7:0]                dom_g;
    logic [7:0]                dom_h;
    logic [7:0]                dom_i;
    logic [7:0]                dom_j;
    logic [7:0]                dom_xof;
    dpk_layout_t               layout;
    dpk_conf_t                 conf;
    logic [LaneW-1:0]          lanes_log2;
    logic                      hiding;
  } dpk_param_t;

  // completion record, 2 words
  localparam int unsigned CplWords = 2;
  localparam int unsigned CplBytes = 16;
  localparam int unsigned CplSuppliedBit = 52;

  // fixed sizes of byte strings
  localparam int unsigned SeedBytes = 32;
  localparam int unsigned SeedWords = 4;
  localparam int unsigned SaltBytes = 16;
  localparam int unsigned SaltWords = 2;
  localparam int unsigned HashBytes = 32;
  localparam int unsigned DkShareWords = 12;

  // scratch slots, one word address each slot base
  localparam logic [ScratchAddrW-1:0] SlotSeedKem = 5'd0;
  localparam logic [ScratchAddrW-1:0] SlotSigma = 5'd4;
  localparam logic [ScratchAddrW-1:0] SlotSeedDk = 5'd8;
  localparam logic [ScratchAddrW-1:0] SlotSeedEk = 5'd12;
  localparam logic [ScratchAddrW-1:0] SlotMsg = 5'd16;
  localparam logic [ScratchAddrW-1:0] SlotSalt = 5'd20;
  localparam logic [ScratchAddrW-1:0] SlotHashEk = 5'd22;

  // register map
  localparam logic [RegAddrW-1:0] RegId = 12'h000;
  localparam logic [RegAddrW-1:0] RegVersion = 12'h004;
  localparam logic [RegAddrW-1:0] RegStatus = 12'h008;
  localparam logic [RegAddrW-1:0] RegAlarmClear = 12'h00C;
  localparam logic [RegAddrW-1:0] RegIrqStatus = 12'h010;
  localparam logic [RegAddrW-1:0] RegEntropyCutoff = 12'h014;
  localparam logic [RegAddrW-1:0] RegReseedLimit = 12'h018;
  localparam logic [RegAddrW-1:0] RegKaCtrl = 12'h01C;
  localparam int unsigned KaLockBit = 31;
  localparam logic [RegAddrW-1:0] RegCtxBase = 12'h100;
  localparam int unsigned CtxStride = 'h40;

  localparam logic [5:0] CtxDescBase = 6'h00;
  localparam logic [5:0] CtxDescSize = 6'h04;
  localparam logic [5:0] CtxDescTail = 6'h08;
  localparam logic [5:0] CtxDescHead = 6'h0C;
  localparam logic [5:0] CtxCplBase = 6'h10;
  localparam logic [5:0] CtxCplSize = 6'h14;
  localparam logic [5:0] CtxCplTail = 6'h18;
  localparam logic [5:0] CtxCplHead = 6'h1C;
  localparam logic [5:0] CtxWinBase = 6'h20;
  localparam logic [5:0] CtxWinEnd = 6'h24;
  localparam logic [5:0] CtxCtrl = 6'h28;
  localparam logic [5:0] CtxStatus = 6'h2C;
  localparam logic [5:0] CtxIrq = 6'h30;

  localparam logic [31:0] BlockId = 32'h44504B4D;
  localparam logic [31:0] BlockVersion = 32'h0001_0001;
  localparam int unsigned RingIdxW = 16;

  // streams, one per share domain, moving in lockstep
  typedef struct packed {
    logic             valid;
    logic             last;
    logic [StrbW-1:0] strb;
    logic [WordW-1:0] data;
  } dpk_strm_t;

  // dma commands
  typedef struct packed {
    logic                write;
    logic                share;
    logic [AxiAddrW-1:0] addr;
    logic [ByteLenW-1:0] bytes;
    logic                key;
  } dpk_dma_cmd_t;

  typedef struct packed {
    logic                check;
    logic [AxiAddrW-1:0] base;
    logic [AxiAddrW-1:0] limit;
  } dpk_window_t;

  // ram requests
  typedef struct packed {
    logic                  cs;
    logic                  we;
    logic [DenseAddrW-1:0] addr;
    logic [WordW-1:0]      wdata;
  } dpk_dense_req_t;

  typedef struct packed {
    logic                cs;
    logic [AccAddrW-1:0] addr;
  } dpk_acc_rd_req_t;

  typedef struct packed {
    logic                cs;
    logic [AccAddrW-1:0] addr;
    logic [WordW-1:0]    wdata;
  } dpk_acc_wr_req_t;

  typedef struct packed {
    logic                 cs;
    logic                 we;
    logic [CoefAddrW-1:0] addr;
    logic [CoefW-1:0]     wdata;
  } dpk_coef_req_t;

  typedef struct packed {
    logic               cs;
    logic               we;
    logic [CtAddrW-1:0] addr;
    logic [WordW-1:0]   wdata;
  } dpk_ct_req_t;

  typedef struct packed {
    logic                    cs;
    logic                    we;
    logic [ScratchAddrW-1:0] addr;
    logic [WordW-1:0]        wdata;
  } dpk_scratch_req_t;

  // unit commands
  typedef struct packed {
    logic [ByteLenW-1:0] absorb_bytes;
    logic [7:0]          dom;
    logic                dom_first;
    logic [ByteLenW-1:0] squeeze_bytes;
    logic                public_out;
    logic                sha3;
    logic                rate72;
  } dpk_keccak_cmd_t;

  typedef enum logic [1:0] {
    SampFixedWeightRej = 2'd0,
    SampFixedWeight    = 2'd1,
    SampVect           = 2'd2
  } dpk_samp_mode_e;

  typedef struct packed {
    dpk_samp_mode_e       mode;
    logic [1:0]           vectors;
    logic [7:0]           weight;
    logic [CoefAddrW-1:0] base;
    logic                 be;
    logic                 chunk;
    logic                 pad;
  } dpk_samp_cmd_t;

  typedef struct packed {
    logic [CoefAddrW-1:0] sparse1_base;
    logic [CoefAddrW-1:0] sparse2_base;
    logic [7:0]           weight;
    logic                 insert;
  } dpk_mul_cmd_t;

  typedef struct packed {
    logic [2:0] words;
    logic       secret;
  } dpk_draw_cmd_t;

  // reed-muller and reed-solomon symbols, one bus per share domain, moving in lockstep
  typedef struct packed {
    logic       valid;
    logic       last;
    logic [7:0] data;
  } dpk_sym_t;

  typedef enum logic {
    RmDecode = 1'b0,
    RmEncode = 1'b1
  } dpk_rm_mode_e;

  typedef struct packed {dpk_rm_mode_e mode;} dpk_rm_cmd_t;

  typedef enum logic {
    RsDecode = 1'b0,
    RsEncode = 1'b1
  } dpk_rs_mode_e;

  typedef struct packed {dpk_rs_mode_e mode;} dpk_rs_cmd_t;

  // submodn request and result
  typedef struct packed {
    logic          valid;
    logic [NW-1:0] share0;
    logic [NW-1:0] share1;
    logic [NW-1:0] sa1;
  } dpk_submodn_req_t;

  typedef struct packed {
    logic          valid;
    logic [NW-1:0] sa0;
  } dpk_submodn_rsp_t;

  function automatic logic [WordCountW-1:0] words_of_bits(input logic [NW-1:0] bits);
    return WordCountW'((32'(bits) + 32'd63) >> 6);
  endfunction

endpackage
