module dpk_route_align_chk
  import dpk_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     en_i,
    input logic                     clear_i,
    input logic                     start_i,
    input logic      [         2:0] in_offset_i,
    input logic      [         2:0] out_offset_i,
    input logic      [ByteLenW-1:0] bytes_i,
    input logic                     done_o,
    input dpk_strm_t                in_strm0_i,
    input dpk_strm_t                in_strm1_i,
    input logic                     in_ready_o,
    input dpk_strm_t                out_strm0_o,
    input dpk_strm_t                out_strm1_o,
    input logic                     out_ready_i,
    input logic                     busy_q,
    input logic      [   WordW-1:0] prev0_q,
    input logic      [   WordW-1:0] prev1_q
);

  // disable iff samples the asynchronous reset as data, which is intended here
  /* verilator lint_off SYNCASYNCNET */

  // A gated clock has no tick while the reset is asserted, and Verilator tests disable iff only at
  // ticks. A reset inside an attempt is therefore held here until the next tick, where the attempt
  // is skipped as the standard's disable iff would end it.
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
    else reset_seen_q <= 1'b0;
  end

  function automatic logic [WordW-1:0] byte_mask(input logic [StrbW-1:0] strb);
    logic [WordW-1:0] mask;
    for (int b = 0; b < StrbW; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic logic contiguous(input logic [StrbW-1:0] strb);
    logic [StrbW:0] low;
    low = {1'b0, strb} >> $countones(~strb & (strb - 1'b1));
    return (low & (low + 1'b1)) == '0;
  endfunction

  logic take_in, take_out;
  assign take_in  = en_i && in_strm0_i.valid && in_ready_o;
  assign take_out = en_i && out_strm0_o.valid && out_ready_i;

  // output words
  strb_nonzero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_strm0_o.valid |-> out_strm0_o.strb != '0);

  strb_contiguous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_strm0_o.valid |-> contiguous(
      out_strm0_o.strb
  ));

  shares_same_strb_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_strm0_o.valid |->
      out_strm1_o.valid && (out_strm1_o.strb == out_strm0_o.strb) &&
      (out_strm1_o.last == out_strm0_o.last));

  no_bytes_outside_strb_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_strm0_o.valid |->
      ((out_strm0_o.data | out_strm1_o.data) & ~byte_mask(
      out_strm0_o.strb
  )) == '0);

  idle_output_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_strm0_o.valid |->
      (out_strm0_o == '0) && (out_strm1_o == '0));

  // A word offered and not taken is withdrawn while the enable is low and offered again unchanged
  // at the next enabled tick, unless a clear empties the aligner there. The word is kept here
  // because ticks with the enable low, as in a drain, can come in between.
  logic held_q;
  dpk_strm_t held0_q, held1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      held0_q <= '0;
      held1_q <= '0;
    end else if (en_i) begin
      held_q  <= out_strm0_o.valid && !out_ready_i && !clear_i;
      held0_q <= out_strm0_o;
      held1_q <= out_strm1_o;
    end
  end

  output_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q && en_i && !clear_i |->
      (out_strm0_o == held0_q) && (out_strm1_o == held1_q));

  disabled_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i |->
      !out_strm0_o.valid && !out_strm1_o.valid && !in_ready_o && !done_o);

  // a start while a word is held would hand that word to the sinks of the new transfer
  start_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i && start_i && !clear_i |->
      !busy_q && !out_strm0_o.valid);

  // a transfer of no bytes would never end, and the step that started it would hang
  start_nonempty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i && start_i |-> bytes_i != '0);

  input_only_while_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o |-> busy_q);

  // a clear leaves no data behind
  cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i && clear_i |=>
      reset_seen_q || (prev0_q == '0) && (prev1_q == '0) && !out_strm0_o.valid && !out_strm1_o.valid);

  // byte scoreboard per share: the field bytes of the input come out in order at the output
  // offset, and the transfer ends after exactly the field's words
  byte unsigned expect0[$], expect1[$];
  int unsigned skip, remaining, in_words, out_words, in_want, out_want, out_bytes, bytes_want;
  int unsigned out_place;
  logic active;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || (en_i && clear_i)) begin
      expect0.delete();
      expect1.delete();
      active <= 1'b0;
    end else if (en_i && start_i) begin
      expect0.delete();
      expect1.delete();
      skip = in_offset_i;
      remaining = bytes_i;
      bytes_want = bytes_i;
      in_want = (32'(in_offset_i) + bytes_i + 7) / 8;
      out_want = (32'(out_offset_i) + bytes_i + 7) / 8;
      out_place = out_offset_i;
      in_words = 0;
      out_words = 0;
      out_bytes = 0;
      active <= bytes_i != '0;
    end else begin
      if (take_in) begin
        if (!active) $error("dpk_route_align_chk: input taken outside a transfer");
        in_words++;
        for (int b = 0; b < StrbW; b++) begin
          if (skip != 0) begin
            skip--;
          end else if (remaining != 0) begin
            expect0.push_back(in_strm0_i.data[8*b+:8]);
            expect1.push_back(in_strm1_i.data[8*b+:8]);
            remaining--;
          end
        end
      end
      if (take_out) begin
        if (!active) $error("dpk_route_align_chk: output given outside a transfer");
        for (int b = 0; b < StrbW; b++) begin
          if (out_strm0_o.strb[b]) begin
            if (out_words == 0 && b < out_place)
              $error(
                  "dpk_route_align_chk: byte %0d strobed below the output offset %0d", b, out_place
              );
            if (expect0.size() == 0) begin
              $error("dpk_route_align_chk: output byte with no input byte behind it");
            end else begin
              if (out_strm0_o.data[8*b+:8] !== expect0[0] ||
                  out_strm1_o.data[8*b+:8] !== expect1[0])
                $error(
                    "dpk_route_align_chk: byte %0d of output word %0d is %h/%h, expected %h/%h",
                    b,
                    out_words,
                    out_strm0_o.data[8*b+:8],
                    out_strm1_o.data[8*b+:8],
                    expect0[0],
                    expect1[0]
                );
              void'(expect0.pop_front());
              void'(expect1.pop_front());
            end
            out_bytes++;
          end
        end
        out_words++;
        if (out_strm0_o.last != (out_words == out_want))
          $error("dpk_route_align_chk: last on output word %0d of %0d", out_words, out_want);
        if (out_strm0_o.last) begin
          if (in_words != in_want)
            $error(
                "dpk_route_align_chk: %0d input words taken, the field spans %0d", in_words, in_want
            );
          if (out_bytes != bytes_want)
            $error(
                "dpk_route_align_chk: %0d bytes given, the field has %0d", out_bytes, bytes_want
            );
          active <= 1'b0;
        end
      end
    end
  end

  done_on_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o == (take_out && out_strm0_o.last));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind dpk_route_align dpk_route_align_chk u_route_align_chk (.*);
