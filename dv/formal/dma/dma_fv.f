dpk_pkg.sv
dpk_fifo.sv
dpk_ram_1r1w.sv
dpk_dma_pkg.sv
dpk_clk_gate_fv.sv
dpk_dma_req.sv
dpk_dma_rdbuf.sv
dpk_dma_rd.sv
dpk_dma_wr.sv
dpk_dma.sv
dpk_fv_reset.sv
dpk_dma_fv.sv
