package dpk_tb_pkg;

  import dpk_pkg::*;

  typedef logic [15:0][63:0] dpk_tb_block_t;

  // axi response codes
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // buffer lengths in bytes
  localparam int unsigned DefaultSeedBytes = 32;
  localparam int unsigned DefaultSaltBytes = 16;
  localparam int unsigned DkBytes = 96;
  localparam int unsigned KeyBytes = 32;

  // RESEED_LIMIT after reset
  localparam logic [31:0] ResetReseedLimit = 32'd36864;

  // known-answer mode and VERSION of this release
  localparam logic [31:0] ReleaseVersion = 32'h0001_0001;
  localparam logic [11:0] KaCtrlAddr = 12'h01C;
  localparam int unsigned KaCtrlLockBit = 31;
  localparam logic [31:0] KaCtrlMask = 32'h8000_FFFF;
  localparam int unsigned DescSuppliedBit = 5;
  localparam int unsigned RecordSuppliedBit = 52;

  function automatic int unsigned words_of(input int unsigned bits);
    return (bits + 63) / 64;
  endfunction

  // buffer sizes of the default layout
  function automatic int unsigned ek_bytes(input int unsigned n);
    return DefaultSeedBytes + (n + 7) / 8;
  endfunction

  function automatic int unsigned ct_bytes(input int unsigned n, input int unsigned l);
    return (n + 7) / 8 + l / 8 + DefaultSaltBytes;
  endfunction

  // a buffer's extent in memory, whole words
  function automatic int unsigned span_of(input int unsigned bytes);
    return 8 * ((bytes + 7) / 8);
  endfunction

  // parameter block fields
  typedef struct {
    int unsigned n;
    int unsigned omega;
    int unsigned omega_r;
    int unsigned l;
    int unsigned n_mu;
    int unsigned threshold;
    int unsigned n1;
    int unsigned k;
    int unsigned delta;
    int unsigned rm_dup;
    int unsigned field_poly;
    byte unsigned dom_g;
    byte unsigned dom_h;
    byte unsigned dom_i;
    byte unsigned dom_j;
    byte unsigned dom_xof;
    logic [GenPolyBytes*8-1:0] gen_poly;
    logic [3:0][63:0] layout;
    // conformance fields, all zero in a first-release block
    int unsigned sigma_bytes;
    bit ks_std;
    bit fw_be;
    bit fw_chunk;
    bit fwr_pad;
    bit [4:0] hash_sha3;
    bit [4:0] hash_rate72;
  } dpk_tb_param_t;

  // words w12 to w15 of the default layout
  // the wide functions are called rather than inlined in Verilator, which would copy their bodies
  // into every test
  function automatic logic [3:0][63:0] default_layout(input int unsigned n, input int unsigned l);
    /*verilator no_inline_task*/
    logic [3:0][63:0] w;
    int unsigned s_bytes;
    s_bytes = (n + 7) / 8;
    w[0] = 64'h0000_4688_0088_0008;
    w[1] = {3'd0, 5'(DefaultSaltBytes), 2'd0, 6'(DefaultSeedBytes), 16'(ek_bytes(n)),
            16'(DefaultSeedBytes), 16'd0};
    w[2] = {16'(DkBytes), 16'(2 * DefaultSeedBytes), 16'(DefaultSeedBytes), 16'd0};
    w[3] = {16'(ct_bytes(n, l)), 16'(s_bytes + l / 8), 16'(s_bytes), 16'd0};
    return w;
  endfunction

  function automatic dpk_tb_block_t param_block(input dpk_tb_param_t p);
    /*verilator no_inline_task*/
    dpk_tb_block_t w;
    w = '0;
    w[0][15:0] = 16'(p.n);
    w[0][23:16] = 8'(p.omega);
    w[0][31:24] = 8'(p.omega_r);
    w[0][47:32] = 16'(p.l);
    w[1][23:0] = 24'(p.n_mu);
    w[1][55:32] = 24'(p.threshold);
    w[2][7:0] = 8'(p.n1);
    w[2][15:8] = 8'(p.k);
    w[2][23:16] = 8'(p.delta);
    w[2][31:24] = 8'(p.rm_dup);
    w[2][39:32] = 8'(p.field_poly);
    w[2][45:40] = 6'(p.sigma_bytes);
    w[2][51:48] = {p.fwr_pad, p.fw_chunk, p.fw_be, p.ks_std};
    w[3][7:0] = p.dom_g;
    w[3][15:8] = p.dom_h;
    w[3][23:16] = p.dom_i;
    w[3][31:24] = p.dom_j;
    w[3][39:32] = p.dom_xof;
    w[3][44:40] = p.hash_sha3;
    w[3][52:48] = p.hash_rate72;
    for (int i = 0; i < 8; i++) w[4+i] = p.gen_poly[64*i+:64];
    for (int i = 0; i < 4; i++) w[12+i] = p.layout[i];
    return w;
  endfunction

  // barrett constant and threshold for n
  function automatic void set_barrett(inout dpk_tb_param_t p);
    /*verilator no_inline_task*/
    p.n_mu = (1 << 24) / p.n;
    p.threshold = p.n_mu * p.n;
  endfunction

  // length of sigma in a parameter block, seed_bytes where sigma_bytes is zero
  function automatic int unsigned sigma_length(input dpk_tb_block_t b);
    return b[2][45:40] != 0 ? int'(b[2][45:40]) : int'(b[13][53:48]);
  endfunction

  // 8-byte words that hold the bytes [offset, offset + bytes)
  function automatic int unsigned words_holding(input int unsigned offset,
                                                input int unsigned bytes);
    return bytes == 0 ? 0 : (offset + bytes - 1) / 8 - offset / 8 + 1;
  endfunction

  // descriptor, addr[i] being word w(i+1)
  typedef struct {
    int unsigned opcode;
    int unsigned flags;
    int unsigned tag;
    longint unsigned addr[8];
  } dpk_tb_desc_t;

  function automatic dpk_tb_block_t desc_block(input dpk_tb_desc_t d);
    /*verilator no_inline_task*/
    dpk_tb_block_t w;
    w = '0;
    w[0][7:0] = 8'(d.opcode);
    w[0][15:8] = 8'(d.flags);
    w[0][63:32] = d.tag;
    for (int i = 0; i < 8; i++) w[1+i] = d.addr[i];
    return w;
  endfunction

  function automatic int unsigned desc_flags(input int unsigned lanes_log2, input bit hiding,
                                             input bit key_mem, input bit key_port,
                                             input bit supplied = 1'b0);
    return lanes_log2 | (int'(hiding) << FlagHiding) | (int'(key_mem) << FlagKeyMem)
        | (int'(key_port) << FlagKeyPort) | (int'(supplied) << DescSuppliedBit);
  endfunction

  // completion record
  typedef struct {
    int unsigned tag;
    int unsigned status;
    int unsigned opcode;
    int unsigned ctx;
    bit supplied;
    int unsigned cycles;
    int unsigned desc_index;
    logic [63:0] w0;
    logic [63:0] w1;
  } dpk_tb_cpl_t;

  function automatic dpk_tb_cpl_t cpl_decode(input logic [63:0] w0, input logic [63:0] w1);
    /*verilator no_inline_task*/
    dpk_tb_cpl_t c;
    c.tag = w0[31:0];
    c.status = w0[39:32];
    c.opcode = w0[47:40];
    c.ctx = w0[51:48];
    c.supplied = w0[RecordSuppliedBit];
    c.cycles = w1[31:0];
    c.desc_index = w1[47:32];
    c.w0 = w0;
    c.w1 = w1;
    return c;
  endfunction

  function automatic string status_name(input int unsigned s);
    /*verilator no_inline_task*/
    case (s)
      0: return "OK";
      1: return "DESC";
      2: return "PARAM";
      3: return "WINDOW";
      4: return "BUS";
      5: return "ENTROPY";
      6: return "ABORT";
      7: return "ALARM";
      8: return "KEY";
      default: return $sformatf("code %0d", s);
    endcase
  endfunction

  // register addresses
  function automatic logic [11:0] ctx_reg(input int unsigned ctx, input logic [5:0] offset);
    return RegCtxBase + 12'(ctx * CtxStride) + 12'(offset);
  endfunction

  // deterministic word streams
  function automatic logic [63:0] mix64(input logic [63:0] x);
    /*verilator no_inline_task*/
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // bus transaction log entry
  typedef struct {
    longint unsigned cycle;
    bit write;
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
    logic [1:0] resp;
  } dpk_tb_bus_rec_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned addr;
    logic [63:0] data;
    logic [7:0] strb;
    int unsigned id;
  } dpk_tb_wbeat_t;

  // sparse memory shared by the bus model and the tests
  class dpk_tb_memory;
    logic [7:0] bytes[longint unsigned];
    dpk_tb_bus_rec_t bursts[$];
    dpk_tb_wbeat_t wbeats[$];

    function logic [63:0] read64(longint unsigned addr);
      logic [63:0] d;
      for (int i = 0; i < 8; i++) begin
        if (bytes.exists(addr + i)) d[8*i+:8] = bytes[addr+i];
        else d[8*i+:8] = 8'h00;
      end
      return d;
    endfunction

    function logic [7:0] read8(longint unsigned addr);
      return bytes.exists(addr) ? bytes[addr] : 8'h00;
    endfunction

    function void write64(longint unsigned addr, logic [63:0] data, logic [7:0] strb = 8'hFF);
      for (int i = 0; i < 8; i++) if (strb[i]) bytes[addr+i] = data[8*i+:8];
    endfunction

    function void write_block(longint unsigned addr, dpk_tb_block_t w);
      for (int i = 0; i < 16; i++) write64(addr + 8 * i, w[i]);
    endfunction

    function void forget(longint unsigned addr, int unsigned length);
      for (longint unsigned a = addr; a < addr + length; a++) bytes.delete(a);
    endfunction

    function bit written(longint unsigned addr);
      return bytes.exists(addr);
    endfunction

    function void clear();
      bytes.delete();
      bursts.delete();
      wbeats.delete();
    endfunction
  endclass

  // memory model settings, changed by the tests at any time
  class dpk_tb_mem_cfg;
    int unsigned ar_ready_pct = 100;
    int unsigned aw_ready_pct = 100;
    int unsigned w_ready_pct = 100;
    int unsigned r_valid_pct = 100;
    int unsigned b_valid_pct = 100;
    int unsigned latency = 2;
    bit interleave = 0;
    bit ar_hold = 0;
    bit rready_high = 1;
    bit early_w = 0;
    bit aw_hold = 0;
    longint unsigned err_lo = 0;
    longint unsigned err_hi = 0;
    logic [1:0] err_resp = RespSlvErr;

    function void zero_wait();
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      r_valid_pct = 100;
      b_valid_pct = 100;
      latency = 1;
      interleave = 0;
      rready_high = 1;
      early_w = 0;
    endfunction

    function void backpressure(int unsigned pct);
      ar_ready_pct = pct;
      aw_ready_pct = pct;
      w_ready_pct = pct;
      r_valid_pct = pct;
      b_valid_pct = pct;
      latency = 3;
      interleave = 1;
      rready_high = 0;
      early_w = 1;
    endfunction
  endclass

  // entropy source settings and log
  class dpk_tb_entropy_cfg;
    longint unsigned seed = 64'h5EED;
    int unsigned valid_pct = 100;
    int unsigned repeat_after = 0;
    longint unsigned copy_index = 0;
    bit restart = 0;
    bit valid_in_reset = 0;
    longint unsigned index = 0;
    logic [63:0] taken[$];

    function logic [63:0] word(longint unsigned i);
      if (repeat_after != 0 && i >= repeat_after) return mix64(seed ^ 64'(repeat_after));
      if (copy_index != 0 && i == copy_index) return mix64(seed ^ (i - 1));
      return mix64(seed ^ i);
    endfunction
  endclass

  // key port beat log
  typedef struct {
    longint unsigned cycle;
    logic [255:0] data;
    int unsigned ctx;
    bit share;
  } dpk_tb_key_beat_t;

  class dpk_tb_key_cfg;
    int unsigned ready_pct = 100;
    bit allow_withdraw = 0;
    int unsigned withdrawn = 0;
    dpk_tb_key_beat_t beats[$];
  endclass

endpackage
