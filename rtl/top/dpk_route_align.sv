module dpk_route_align
  import dpk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,
    input logic clear_i,

    input  logic                start_i,
    input  logic [         2:0] in_offset_i,
    input  logic [         2:0] out_offset_i,
    input  logic [ByteLenW-1:0] bytes_i,
    output logic                done_o,

    input  dpk_strm_t in_strm0_i,
    input  dpk_strm_t in_strm1_i,
    output logic      in_ready_o,

    output dpk_strm_t out_strm0_o,
    output dpk_strm_t out_strm1_o,
    input  logic      out_ready_i
);

  localparam int unsigned CountW = ByteLenW - 1;
  localparam int unsigned ByteIdxW = 3;

  function automatic logic [CountW-1:0] words_of(input logic [ByteIdxW-1:0] offset,
                                                 input logic [ByteLenW-1:0] bytes);
    logic [ByteLenW:0] span;
    span = (ByteLenW + 1)'(offset) + (ByteLenW + 1)'(bytes) + (ByteLenW + 1)'(StrbW - 1);
    return CountW'(span >> ByteIdxW);
  endfunction

  // strobes from a byte index up, and below a byte count
  function automatic logic [StrbW-1:0] strb_from(input logic [ByteIdxW-1:0] first);
    return {StrbW{1'b1}} << first;
  endfunction

  function automatic logic [StrbW-1:0] strb_below(input logic [ByteIdxW-1:0] tail);
    return (tail == '0) ? {StrbW{1'b1}} : ~({StrbW{1'b1}} << tail);
  endfunction

  function automatic logic [WordW-1:0] byte_mask(input logic [StrbW-1:0] strb);
    logic [WordW-1:0] mask;
    for (int b = 0; b < StrbW; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // the counts come from the start, and the share-1 valid moves with share 0
  logic unused_in;
  assign unused_in = ^{
    in_strm0_i.last, in_strm0_i.strb, in_strm1_i.valid, in_strm1_i.last, in_strm1_i.strb
  };

  // transfer set at start
  logic busy_q, prime_q;
  logic [ByteIdxW-1:0] shift_q;
  logic [CountW-1:0] in_words_q, out_words_q, in_count_q, out_count_q;
  logic [StrbW-1:0] first_strb_q, last_strb_q;
  logic [ByteIdxW-1:0] end_byte;

  assign end_byte = out_offset_i + bytes_i[ByteIdxW-1:0];

  // each output word is the window {next input word, previous input word} shifted by the byte
  // distance. When the field moves down in its word the first input word only fills the window,
  // and when it moves up the window starts with a zero previous word.
  logic in_left, out_left, need_input, prime, out_free, produce, consume, out_take;

  assign in_left = in_count_q != in_words_q;
  assign out_left = out_count_q != out_words_q;
  assign need_input = (out_count_q + CountW'(prime_q)) < in_words_q;
  assign prime = prime_q && (in_count_q == '0) && in_left;
  assign out_take = out_strm0_o.valid && out_ready_i;
  assign out_free = !out_strm0_o.valid || out_ready_i;
  assign produce = en_i && busy_q && !prime && out_left && out_free &&
      (!need_input || in_strm0_i.valid);
  assign consume = en_i && busy_q && in_strm0_i.valid && (prime || (produce && need_input));
  assign in_ready_o = en_i && busy_q && (prime || (out_left && out_free && need_input));

  logic ctl_en;
  assign ctl_en = en_i && (start_i || clear_i || consume || produce);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      prime_q <= 1'b0;
      shift_q <= '0;
      in_words_q <= '0;
      out_words_q <= '0;
      in_count_q <= '0;
      out_count_q <= '0;
      first_strb_q <= '0;
      last_strb_q <= '0;
    end else if (ctl_en) begin
      if (clear_i) begin
        busy_q <= 1'b0;
        prime_q <= 1'b0;
        shift_q <= '0;
        in_words_q <= '0;
        out_words_q <= '0;
        in_count_q <= '0;
        out_count_q <= '0;
        first_strb_q <= '0;
        last_strb_q <= '0;
      end else if (start_i) begin
        busy_q <= bytes_i != '0;
        prime_q <= in_offset_i >= out_offset_i;
        shift_q <= in_offset_i - out_offset_i;
        in_words_q <= words_of(in_offset_i, bytes_i);
        out_words_q <= words_of(out_offset_i, bytes_i);
        in_count_q <= '0;
        out_count_q <= '0;
        first_strb_q <= strb_from(out_offset_i);
        last_strb_q <= strb_below(end_byte);
      end else begin
        if (consume) in_count_q <= in_count_q + 1'b1;
        if (produce) begin
          out_count_q <= out_count_q + 1'b1;
          if (out_count_q == out_words_q - 1'b1) busy_q <= 1'b0;
        end
      end
    end
  end

  // output word of this cycle
  logic first_word, last_word;
  logic [StrbW-1:0] strb;
  logic [WordW-1:0] mask;

  assign first_word = out_count_q == '0;
  assign last_word = out_count_q == out_words_q - 1'b1;
  assign strb = (first_word ? first_strb_q : '1) & (last_word ? last_strb_q : '1);
  assign mask = byte_mask(strb);

  // one window per share domain
  logic [WordW-1:0] prev0_q, prev1_q, next0, next1;
  logic [WordW-1:0] word0, word1;

  assign next0 = need_input ? in_strm0_i.data : '0;
  assign next1 = need_input ? in_strm1_i.data : '0;
  assign word0 = WordW'({next0, prev0_q} >> {shift_q, 3'b000}) & mask;
  assign word1 = WordW'({next1, prev1_q} >> {shift_q, 3'b000}) & mask;

  logic prev_en;
  assign prev_en = en_i && (start_i || clear_i || consume);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev0_q <= '0;
      prev1_q <= '0;
    end else if (prev_en) begin
      if (start_i || clear_i) begin
        prev0_q <= '0;
        prev1_q <= '0;
      end else begin
        prev0_q <= in_strm0_i.data;
        prev1_q <= in_strm1_i.data;
      end
    end
  end

  // output registers, zero while empty
  dpk_strm_t out0_q, out1_q;
  logic out_en;
  assign out_en = en_i && (clear_i || produce || out_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out0_q <= '0;
      out1_q <= '0;
    end else if (out_en) begin
      if (clear_i || !produce) begin
        out0_q <= '0;
        out1_q <= '0;
      end else begin
        out0_q <= '{valid: 1'b1, last: last_word, strb: strb, data: word0};
        out1_q <= '{valid: 1'b1, last: last_word, strb: strb, data: word1};
      end
    end
  end

  assign out_strm0_o = en_i ? out0_q : '0;
  assign out_strm1_o = en_i ? out1_q : '0;
  assign done_o = out_take && out_strm0_o.last;

endmodule
