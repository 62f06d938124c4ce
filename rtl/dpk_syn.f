-f rtl/lib/lib.f
-f rtl/host/host.f
-f rtl/dma/dma.f
-f rtl/prng/prng.f
-f rtl/keccak/keccak.f
-f rtl/conv/conv.f
-f rtl/samp/samp.f
-f rtl/mul/mul.f
-f rtl/rm/rm.f
-f rtl/rs/rs.f
-f rtl/cmp/cmp.f
rtl/seq/dpk_seq_pkg.sv
rtl/seq/dpk_seq_rom.sv
rtl/seq/dpk_seq.sv
rtl/top/dpk_route_reader.sv
rtl/top/dpk_route_align.sv
rtl/top/dpk_route.sv
rtl/top/dpk_top.sv
