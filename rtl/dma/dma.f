rtl/dma/dpk_dma_pkg.sv
rtl/dma/dpk_dma_req.sv
rtl/dma/dpk_dma_rdbuf.sv
rtl/dma/dpk_dma_rd.sv
rtl/dma/dpk_dma_wr.sv
rtl/dma/dpk_dma.sv
