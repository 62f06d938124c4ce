module dpk_tb_key_sink
  import dpk_tb_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         valid_i,
  output logic         ready_o,
  input  logic [255:0] data_i,
  input  logic [3:0]   ctx_i,
  input  logic         share_i
);

  // a key as the consumer assembles it from share 0 and the share 1 that follows
  typedef struct {
    longint unsigned cycle;
    logic [255:0] share0;
    logic [255:0] share1;
    int unsigned ctx;
  } key_pair_t;

  // settings and log, changed and read by the tests at any time
  class key_cfg_t;
    int unsigned ready_pct = 100;
    int unsigned stall_pct = 0;
    int unsigned stall_max = 0;
    bit hold = 0;
    bit ready_in_reset = 0;
    bit allow_withdraw = 0;
    int unsigned withdrawn = 0;
    int unsigned discarded = 0;
    dpk_tb_key_beat_t beats[$];
    key_pair_t keys[$];
  endclass

  key_cfg_t cfg = new;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  bit in_reset = 1'b0;
  int unsigned since_release = 0;
  int unsigned stall_left = 0;

  logic wait_q;
  logic [260:0] payload_q;
  bit expect_share1;
  bit zero_seen;
  int unsigned ctx_q;
  logic [255:0] share0_q;

  function automatic void fail(string what);
    errors++;
    $error("key port: %s (cycle %0d)", what, cycle);
  endfunction

  // ready follows the configured pattern: a fixed rate, stretches held low, or held low
  function automatic bit next_ready();
    if (cfg.hold) return 1'b0;
    if (stall_left != 0) begin
      stall_left--;
      return 1'b0;
    end
    if (cfg.stall_max != 0 && $urandom_range(99) < cfg.stall_pct) begin
      stall_left = $urandom_range(cfg.stall_max, 1);
      return 1'b0;
    end
    return $urandom_range(99) < cfg.ready_pct;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (in_reset && valid_i) fail("key valid high while in reset");
      in_reset = 1'b1;
      since_release = 0;
      stall_left = 0;
      ready_o <= cfg.ready_in_reset;
      wait_q <= 1'b0;
      payload_q <= '0;
      expect_share1 = 1'b0;
      zero_seen = 1'b1;
      ctx_q = 0;
      share0_q = '0;
    end else begin
      in_reset = 1'b0;
      cycle++;

      // the block leaves reset two rising edges after the release
      if (since_release < 2 && valid_i) fail("key valid high before the block left reset");
      if (since_release < 3) since_release++;

      // abort and alarm may withdraw a beat, nothing else may
      if (wait_q && (!valid_i || payload_q != {data_i, ctx_i, share_i})) begin
        if (cfg.allow_withdraw && !valid_i && data_i == '0) cfg.withdrawn++;
        else fail("beat changed before ready");
      end
      if (!valid_i && (data_i != '0 || ctx_i != '0 || share_i != 1'b0))
        fail("data, context or share nonzero while valid is low");
      wait_q <= valid_i && !ready_o;
      payload_q <= {data_i, ctx_i, share_i};

      if (!valid_i && data_i == '0) zero_seen = 1'b1;
      if (valid_i && ready_o) begin
        if (share_i && !expect_share1) fail("share 1 without share 0 before it");
        if (!share_i && expect_share1) begin
          // a share 0 without its share 1 is discarded, which only a withdrawal may cause
          if (cfg.allow_withdraw) cfg.discarded++;
          else fail("share 0 twice in a row");
        end
        if (share_i && int'(ctx_i) != ctx_q) fail("share 1 tagged with another context");
        if (!zero_seen) fail("no zero cycle before this beat");
        zero_seen = 1'b0;
        if (share_i && expect_share1) cfg.keys.push_back('{cycle, share0_q, data_i, ctx_i});
        ctx_q = ctx_i;
        share0_q = share_i ? '0 : data_i;
        expect_share1 = !share_i;
        cfg.beats.push_back('{cycle, data_i, ctx_i, share_i});
      end
      ready_o <= next_ready();
    end
  end

endmodule
