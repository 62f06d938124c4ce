module dpk_mul_rot
  import dpk_pkg::*;
  import dpk_mul_pkg::*;
(
    input  logic [        2:0][WordW-1:0] win_i,
    input  logic                          first_partial_i,
    input  logic                          second_partial_i,
    input  logic [   BitW-1:0]            gap_i,
    input  logic [OffsetW-1:0]            offset_i,
    output logic [  WordW-1:0]            word_o
);

  logic [  WordW-1:0] tail_mask;
  logic [3*WordW-1:0] first_spliced;
  logic [2*WordW-1:0] second_spliced;
  logic [3*WordW-1:0] packed_window;

  // a partial word keeps n mod 64 bits and the next word follows right after them
  assign tail_mask = {WordW{1'b1}} >> gap_i;
  assign first_spliced = ({win_i[2], win_i[1], {WordW{1'b0}}} >> gap_i)
                       | {{2 * WordW{1'b0}}, win_i[0] & tail_mask};
  assign second_spliced = ({win_i[2], {WordW{1'b0}}} >> gap_i)
                        | {{WordW{1'b0}}, win_i[1] & tail_mask};

  always_comb begin
    if (first_partial_i) begin
      packed_window = first_spliced;
    end else if (second_partial_i) begin
      packed_window = {second_spliced, win_i[0]};
    end else begin
      packed_window = {win_i[2], win_i[1], win_i[0]};
    end
  end

  assign word_o = WordW'(packed_window >> offset_i);

endmodule
