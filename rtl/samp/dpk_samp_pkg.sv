package dpk_samp_pkg;

  import dpk_pkg::*;
  import dpk_conv_pkg::*;

  // squeeze stream
  localparam int unsigned SampleBytes = 3;
  localparam int unsigned WordSampleBytes = 4;
  localparam int unsigned BlockWords = ShakeRateLanes;
  localparam int unsigned BufferBytes = 16;
  localparam int unsigned BufferCountW = 5;
  localparam int unsigned BlockCountW = 7;

  // duplicate check
  localparam int unsigned BankSize = 8;
  localparam int unsigned BankIdxW = 3;
  localparam int unsigned BankCountW = 4;
  localparam int unsigned MatchRandW = CoefW;
  localparam int unsigned MatchLatency = 2 * 4 + 2;
  localparam int unsigned TreeLatency = 2 * 4;
  localparam int unsigned ChainStepCycles = 4;
  localparam int unsigned SelectLatency = 2;

  // word mode scaling
  localparam int unsigned ProductW = 48;
  localparam int unsigned SupportW = 16;

  // randomness field
  localparam int unsigned ThresholdRandW = SampleW;
  localparam int unsigned SampRandConvLsb = 0;
  localparam int unsigned SampRandThresholdLsb = ConvRandW;
  localparam int unsigned SampRandMatchLsb = SampRandThresholdLsb + ThresholdRandW;
  localparam int unsigned SampRandMatchEnd = SampRandMatchLsb + BankSize * MatchRandW;

  // word mode takes the conversion and threshold slices that only the key sampler uses
  localparam int unsigned SampRandScaleLsb = B2ARandW;
  localparam int unsigned ScaleRandW = 2 * ProductW + 2 * SupportW;
  localparam int unsigned SampRandChainLsb = SampRandScaleLsb + ScaleRandW;
  localparam int unsigned ChainRandW = 2 * BankSize;
  localparam int unsigned SampRandSelectLsb = SampRandMatchEnd;
  localparam int unsigned SelectRandW = BankSize * CoefW;
  localparam int unsigned SampRandUsedW = SampRandSelectLsb + SelectRandW;

  // sample pipeline, in advancing cycles from extraction
  localparam int unsigned ThresholdLatency = SampleW + 3;
  localparam int unsigned BarrettLatency = 5;
  localparam int unsigned AcceptDelay = B2ALatency - ThresholdLatency + BarrettLatency + RedLatency;
  localparam int unsigned InflightW = 8;

  // sampler states
  typedef enum logic [3:0] {
    StIdle,
    StVect,
    StFill,
    StDrain,
    StPlan,
    StLoad,
    StPass,
    StSettle,
    StDecide,
    StChain,
    StSelect,
    StWrite,
    StDone
  } dpk_samp_state_e;

endpackage
