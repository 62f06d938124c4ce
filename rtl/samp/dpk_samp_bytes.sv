module dpk_samp_bytes
  import dpk_pkg::*;
  import dpk_conv_pkg::*;
  import dpk_samp_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    word_mode_i,
    input  logic                    extract_i,
    input  logic [             2:0] skip_i,
    input  logic                    take_i,
    input  logic [       WordW-1:0] data0_i,
    input  logic [       WordW-1:0] data1_i,
    output logic [BufferCountW-1:0] count_o,
    output logic                    room_o,
    output logic [        B2AW-1:0] head0_o,
    output logic [        B2AW-1:0] head1_o
);

  logic [8*BufferBytes-1:0] bytes0_q, bytes1_q, bytes0_d, bytes1_d;
  logic [BufferCountW-1:0] count_q, count_d, count_mid, sample_bytes, pop_bytes;

  // skipped bytes leave together with the sample in front of them
  assign sample_bytes = word_mode_i ? BufferCountW'(WordSampleBytes) : BufferCountW'(SampleBytes);
  assign pop_bytes = sample_bytes + BufferCountW'(skip_i);
  assign count_mid = extract_i ? count_q - pop_bytes : count_q;

  // shift out, then append
  always_comb begin
    bytes0_d = bytes0_q;
    bytes1_d = bytes1_q;
    if (extract_i && word_mode_i) begin
      bytes0_d = bytes0_q >> (8 * WordSampleBytes);
      bytes1_d = bytes1_q >> (8 * WordSampleBytes);
    end else if (extract_i) begin
      bytes0_d = bytes0_q >> (8 * SampleBytes);
      bytes1_d = bytes1_q >> (8 * SampleBytes);
    end
    if (extract_i) begin
      bytes0_d = bytes0_d >> (8 * skip_i);
      bytes1_d = bytes1_d >> (8 * skip_i);
    end
    count_d = count_mid;
    if (take_i) begin
      bytes0_d = bytes0_d | ((8 * BufferBytes)'(data0_i) << (8 * count_mid));
      bytes1_d = bytes1_d | ((8 * BufferBytes)'(data1_i) << (8 * count_mid));
      count_d  = count_mid + BufferCountW'(StrbW);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bytes0_q <= '0;
      bytes1_q <= '0;
      count_q  <= '0;
    end else if (clear_i || extract_i || take_i) begin
      bytes0_q <= clear_i ? '0 : bytes0_d;
      bytes1_q <= clear_i ? '0 : bytes1_d;
      count_q  <= clear_i ? '0 : count_d;
    end
  end

  assign count_o = count_q;
  assign room_o  = (count_mid <= BufferCountW'(BufferBytes - StrbW));
  assign head0_o = bytes0_q[B2AW-1:0];
  assign head1_o = bytes1_q[B2AW-1:0];

endmodule
