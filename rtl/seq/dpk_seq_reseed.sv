module dpk_seq_reseed
  import dpk_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  seq_reseed_chunks_i,
    input  logic                  seq_reseed_bound_i,
    input  logic                  seq_reseed_sample_i,
    input  logic [           7:0] seq_reseed_omega_i,
    input  logic [           7:0] seq_reseed_omega_r_i,
    input  logic [WordCountW-1:0] seq_reseed_m_i,
    input  logic [     LaneW-1:0] seq_reseed_lanes_log2_i,
    input  logic                  seq_reseed_hiding_i,
    input  logic [PrngCountW-1:0] prng_seq_left_i,
    output logic                  reseed_seq_near_o,
    output logic                  reseed_seq_near_r_o
);

  // steps of a multiplication beyond m per chunk, the hiding segments' worst case, a margin for the
  // rejection sampling of the chunk's common rotation share, and the conversions ahead of the first
  // chunk with the drain after the last
  localparam int unsigned ChunkSteps = 12;
  localparam int unsigned HidingSteps = 5;
  localparam int unsigned RejectSteps = 4;
  localparam int unsigned FixedSteps = 40;
  localparam int unsigned ChunksW = 8;
  localparam int unsigned SpanW = WordCountW + 1;
  localparam int unsigned BoundW = ChunksW + SpanW + 1;

  logic [ChunksW-1:0] chunks_d, chunks_q, chunks_r_d, chunks_r_q;
  logic [SpanW-1:0] span_d, span_q;
  logic [BoundW-1:0] fixed_steps;
  logic [BoundW-1:0] bound_d, bound_q, bound_r_d, bound_r_q;
  logic near_d, near_q, near_r_d, near_r_q;

  // chunks of C support pairs, rounded up by a shift
  function automatic logic [ChunksW-1:0] chunks_of(input logic [7:0] weight,
                                                   input logic [LaneW-1:0] lanes_log2);
    logic [ChunksW:0] padded;
    padded = (ChunksW + 1)'(weight) + (ChunksW + 1)'((1 << lanes_log2) - 1);
    return ChunksW'(padded >> lanes_log2);
  endfunction

  assign chunks_d = chunks_of(seq_reseed_omega_i, seq_reseed_lanes_log2_i);
  assign chunks_r_d = chunks_of(seq_reseed_omega_r_i, seq_reseed_lanes_log2_i);
  assign span_d = SpanW'(seq_reseed_m_i) + SpanW'(ChunkSteps + RejectSteps)
      + (seq_reseed_hiding_i ? SpanW'(HidingSteps) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunks_q <= '0;
      chunks_r_q <= '0;
      span_q <= '0;
    end else if (seq_reseed_chunks_i) begin
      chunks_q <= chunks_d;
      chunks_r_q <= chunks_r_d;
      span_q <= span_d;
    end
  end

  // the products are taken while the job's first reseed runs
  assign fixed_steps = BoundW'(FixedSteps) + (BoundW'(4) << seq_reseed_lanes_log2_i);
  assign bound_d = BoundW'(chunks_q * span_q) + fixed_steps;
  assign bound_r_d = BoundW'(chunks_r_q * span_q) + fixed_steps;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q   <= '0;
      bound_r_q <= '0;
    end else if (seq_reseed_bound_i) begin
      bound_q   <= bound_d;
      bound_r_q <= bound_r_d;
    end
  end

  // too few steps left for a whole multiplication
  assign near_d   = BoundW'(prng_seq_left_i) < bound_q;
  assign near_r_d = BoundW'(prng_seq_left_i) < bound_r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_q   <= 1'b0;
      near_r_q <= 1'b0;
    end else if (seq_reseed_sample_i) begin
      near_q   <= near_d;
      near_r_q <= near_r_d;
    end
  end

  assign reseed_seq_near_o   = near_q;
  assign reseed_seq_near_r_o = near_r_q;

endmodule
