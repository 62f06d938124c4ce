rtl/lib/dpk_pkg.sv
rtl/lib/dpk_fifo.sv
rtl/lib/dpk_ram_1r1w.sv
rtl/lib/dpk_clk_gate.sv
-f rtl/lib/macro/macro.f
-f rtl/dma/dma.f
dv/chk/dpk_handshake_chk.sv
dv/chk/dpk_fifo_chk.sv
dv/chk/dpk_axi_chk.sv
dv/chk/dpk_dma_chk.sv
dv/chk/dpk_dma_order_chk.sv
dv/unit/dma/dpk_dma_mem.sv
dv/unit/dma/dpk_dma_tb.sv
