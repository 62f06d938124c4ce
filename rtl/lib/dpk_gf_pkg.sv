package dpk_gf_pkg;

  // gf(2^8) with a programmable polynomial x^8 + poly, bit t of a byte being the coefficient of x^t
  localparam int unsigned GfW = 8;
  localparam int unsigned GfProdW = 2 * GfW - 1;
  localparam int unsigned GfRedRows = GfW - 1;

  typedef logic [GfW-1:0] gf_t;

  // row r holds x^(8+r) mod the field polynomial
  typedef logic [GfRedRows-1:0][GfW-1:0] gf_red_t;

  function automatic gf_t gf_xtime(input gf_t a, input gf_t poly);
    return {a[GfW-2:0], 1'b0} ^ (a[GfW-1] ? poly : '0);
  endfunction

  // multiply by x^-1, which needs bit 0 of the polynomial set; that bit only clears bit 0 of the
  // folded byte, which the shift drops
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gf_t gf_xtime_inv(input gf_t a, input gf_t poly);
    logic [GfW-1:1] folded;
    folded = a[GfW-1:1] ^ (a[0] ? poly[GfW-1:1] : '0);
    return {a[0], folded};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic gf_red_t gf_red_table(input gf_t poly);
    gf_red_t table_rows;
    table_rows[0] = poly;
    for (int r = 1; r < GfRedRows; r++) table_rows[r] = gf_xtime(table_rows[r-1], poly);
    return table_rows;
  endfunction

  function automatic gf_t gf_reduce(input logic [GfProdW-1:0] p, input gf_red_t red);
    gf_t result;
    result = p[GfW-1:0];
    for (int r = 0; r < GfRedRows; r++) result ^= p[GfW+r] ? red[r] : '0;
    return result;
  endfunction

  function automatic logic [GfProdW-1:0] gf_clmul(input gf_t a, input gf_t b);
    logic [GfProdW-1:0] p;
    p = '0;
    for (int i = 0; i < GfW; i++) p ^= a[i] ? (GfProdW'(b) << i) : '0;
    return p;
  endfunction

  function automatic gf_t gf_mul(input gf_t a, input gf_t b, input gf_red_t red);
    return gf_reduce(gf_clmul(a, b), red);
  endfunction

endpackage
