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

  dpk_tb_key_cfg cfg = new;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  bit in_reset = 1'b0;

  logic wait_q;
  logic [260:0] payload_q;
  bit expect_share1;
  bit zero_seen;
  int unsigned ctx_q;

  function automatic void fail(string what);
    errors++;
    $error("key port: %s (cycle %0d)", what, cycle);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (in_reset && valid_i) fail("key valid high while in reset");
      in_reset = 1'b1;
      ready_o <= 1'b0;
      wait_q <= 1'b0;
      payload_q <= '0;
      expect_share1 = 1'b0;
      zero_seen = 1'b1;
      ctx_q = 0;
    end else begin
      in_reset = 1'b0;
      cycle++;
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
        if (!share_i && expect_share1 && !cfg.allow_withdraw) fail("share 0 twice in a row");
        if (share_i && int'(ctx_i) != ctx_q) fail("share 1 tagged with another context");
        if (!zero_seen) fail("no zero cycle before this beat");
        zero_seen = 1'b0;
        ctx_q = ctx_i;
        expect_share1 = !share_i;
        cfg.beats.push_back('{cycle, data_i, ctx_i, share_i});
      end
      ready_o <= $urandom_range(99) < cfg.ready_pct;
    end
  end

endmodule
