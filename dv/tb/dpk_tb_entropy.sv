module dpk_tb_entropy
  import dpk_tb_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  output logic        valid_o,
  input  logic        ready_i,
  output logic [63:0] data_o
);

  dpk_tb_entropy_cfg cfg = new;
  int unsigned errors = 0;
  bit in_reset = 1'b0;

  // a word once offered stays until it is taken
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (in_reset && ready_i) begin
        errors++;
        $error("entropy ready high while in reset");
      end
      in_reset = 1'b1;
      // a source may already offer its word while the block is in reset
      valid_o <= cfg.valid_in_reset;
      data_o <= cfg.valid_in_reset ? cfg.word(cfg.index) : '0;
    end else begin
      in_reset = 1'b0;
      if (valid_o && ready_i) begin
        cfg.taken.push_back(data_o);
        cfg.index++;
      end

      // a word on offer cannot be withdrawn, so after a restart it is taken as word 0, which
      // only feeds the reseed and so only the masks
      if (cfg.restart) begin
        cfg.restart = 1'b0;
        cfg.index = 0;
      end
      if (valid_o && !ready_i) begin
        valid_o <= 1'b1;
      end else if ($urandom_range(99) < cfg.valid_pct) begin
        valid_o <= 1'b1;
        data_o <= cfg.word(cfg.index);
      end else begin
        valid_o <= 1'b0;
        data_o <= '0;
      end
    end
  end

endmodule
