module dpk_host_layout_check
  import dpk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 job_layout_en_i,
    input  dpk_layout_t          job_layout_i,
    input  logic        [NW-1:0] job_layout_n_i,
    input  logic        [NW-1:0] job_layout_l_i,
    output logic                 layout_job_error_o
);

  localparam int unsigned EndW = LayoutOffW + 1;
  localparam int unsigned CodeSpan = 1 << HashFieldW;

  typedef enum int unsigned {
    FieldSeedEk  = 0,
    FieldS       = 1,
    FieldSeedDk  = 2,
    FieldSigma   = 3,
    FieldSeedKem = 4,
    FieldU       = 5,
    FieldV       = 6,
    FieldSalt    = 7
  } dpk_field_e;
  localparam int unsigned NumFields = 8;

  // a used position holds each code once, an unused position holds zero
  function automatic logic order_bad(input logic [HashFieldsMax-1:0][HashFieldW-1:0] order,
                                     input int unsigned fields);
    logic [CodeSpan-1:0] seen;
    logic unused_set;
    seen = '0;
    unused_set = 1'b0;
    for (int p = 0; p < HashFieldsMax; p++) begin
      if (p < fields) seen |= CodeSpan'(1) << order[p];
      else unused_set |= order[p] != '0;
    end
    return unused_set || (seen != CodeSpan'((1 << fields) - 1));
  endfunction

  // the domain positions take any value
  logic unused_dom_first;
  assign unused_dom_first = ^{
    job_layout_i.hash_h.dom_first,
    job_layout_i.hash_g.dom_first,
    job_layout_i.hash_j.dom_first,
    job_layout_i.dom_first_i,
    job_layout_i.dom_first_xof
  };

  // field offsets and lengths
  logic [NumFields-1:0][LayoutOffW-1:0] offset;
  logic [NumFields-1:0][EndW-1:0] length;
  logic [LayoutOffW-1:0] vector_bytes;

  assign vector_bytes = LayoutOffW'((EndW'(job_layout_n_i) + EndW'(7)) >> 3);

  assign offset[FieldSeedEk] = job_layout_i.off_seed_ek;
  assign offset[FieldS] = job_layout_i.off_s;
  assign offset[FieldSeedDk] = job_layout_i.off_seed_dk;
  assign offset[FieldSigma] = job_layout_i.off_sigma;
  assign offset[FieldSeedKem] = job_layout_i.off_seed_kem;
  assign offset[FieldU] = job_layout_i.off_u;
  assign offset[FieldV] = job_layout_i.off_v;
  assign offset[FieldSalt] = job_layout_i.off_salt;

  assign length[FieldSeedEk] = EndW'(job_layout_i.seed_bytes);
  assign length[FieldS] = EndW'(vector_bytes);
  assign length[FieldSeedDk] = EndW'(job_layout_i.seed_bytes);
  assign length[FieldSigma] = EndW'(job_layout_i.sigma_bytes);
  assign length[FieldSeedKem] = EndW'(job_layout_i.seed_bytes);
  assign length[FieldU] = EndW'(vector_bytes);
  assign length[FieldV] = EndW'(job_layout_l_i >> 3);
  assign length[FieldSalt] = EndW'(job_layout_i.salt_bytes);

  // stage 1: field ends, lengths and orders
  logic bad_order_h, bad_order_g, bad_order_j;
  assign bad_order_h = order_bad(job_layout_i.hash_h.order, FieldsH);
  assign bad_order_g = order_bad(job_layout_i.hash_g.order, FieldsG);
  assign bad_order_j = order_bad(job_layout_i.hash_j.order, FieldsJ);

  logic [NumFields-1:0][EndW-1:0] end_q;
  logic bad_order_q, bad_length_q, bad_ct_q;

  for (genvar f = 0; f < NumFields; f++) begin : gen_end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) end_q[f] <= '0;
      else if (job_layout_en_i) end_q[f] <= EndW'(offset[f]) + length[f];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_order_q  <= 1'b0;
      bad_length_q <= 1'b0;
      bad_ct_q     <= 1'b0;
    end else if (job_layout_en_i) begin
      bad_order_q <= bad_order_h || bad_order_g || bad_order_j;
      bad_length_q <= (job_layout_i.seed_bytes == '0) ||
          (job_layout_i.seed_bytes > 6'(SeedBytesMax)) || (job_layout_i.salt_bytes == '0) ||
          (job_layout_i.salt_bytes > 5'(SaltBytesMax)) ||
          (job_layout_i.sigma_bytes > 6'(SeedBytesMax));
      bad_ct_q <= EndW'(job_layout_i.ct_bytes) > EndW'(CtBytesMax);
    end
  end

  // stage 2: fields inside their buffers and apart from each other
  function automatic logic apart(
      input logic [LayoutOffW-1:0] first_offset, input logic [EndW-1:0] first_end,
      input logic [LayoutOffW-1:0] second_offset, input logic [EndW-1:0] second_end);
    return (first_end <= EndW'(second_offset)) || (second_end <= EndW'(first_offset));
  endfunction

  logic outside_ek, outside_dk, outside_ct, overlap_ek, overlap_dk, overlap_ct;

  assign outside_ek = (end_q[FieldSeedEk] > EndW'(job_layout_i.ek_bytes)) ||
      (end_q[FieldS] > EndW'(job_layout_i.ek_bytes));
  assign outside_dk = (end_q[FieldSeedDk] > EndW'(job_layout_i.dk_bytes)) ||
      (end_q[FieldSigma] > EndW'(job_layout_i.dk_bytes)) ||
      (end_q[FieldSeedKem] > EndW'(job_layout_i.dk_bytes));
  assign outside_ct = (end_q[FieldU] > EndW'(job_layout_i.ct_bytes)) ||
      (end_q[FieldV] > EndW'(job_layout_i.ct_bytes)) ||
      (end_q[FieldSalt] > EndW'(job_layout_i.ct_bytes));

  assign overlap_ek = !apart(
      offset[FieldSeedEk], end_q[FieldSeedEk], offset[FieldS], end_q[FieldS]
  );
  assign overlap_dk = !apart(
      offset[FieldSeedDk], end_q[FieldSeedDk], offset[FieldSigma], end_q[FieldSigma]
  ) || !apart(
      offset[FieldSeedDk], end_q[FieldSeedDk], offset[FieldSeedKem], end_q[FieldSeedKem]
  ) || !apart(
      offset[FieldSigma], end_q[FieldSigma], offset[FieldSeedKem], end_q[FieldSeedKem]
  );
  assign overlap_ct = !apart(
      offset[FieldU], end_q[FieldU], offset[FieldV], end_q[FieldV]
  ) || !apart(
      offset[FieldU], end_q[FieldU], offset[FieldSalt], end_q[FieldSalt]
  ) || !apart(
      offset[FieldV], end_q[FieldV], offset[FieldSalt], end_q[FieldSalt]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) layout_job_error_o <= 1'b0;
    else if (job_layout_en_i)
      layout_job_error_o <= bad_order_q || bad_length_q || bad_ct_q || outside_ek || outside_dk ||
          outside_ct || overlap_ek || overlap_dk || overlap_ct;
  end

endmodule
