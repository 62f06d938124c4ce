rtl/lib/dpk_ram_1p.sv
rtl/lib/dpk_ram_1r1w.sv
rtl/lib/dpk_fifo.sv
rtl/lib/dpk_sync2.sv
rtl/lib/dpk_rst_sync.sv
-f rtl/lib/macro/macro.f
dv/chk/dpk_fifo_chk.sv
dv/unit/dma/dpk_lib_ram_1p_bench.sv
dv/unit/dma/dpk_lib_ram_1r1w_bench.sv
dv/unit/dma/dpk_lib_fifo_bench.sv
dv/unit/dma/dpk_lib_tb.sv
