rtl/lib/dpk_pkg.sv
rtl/conv/dpk_conv_pkg.sv
rtl/lib/macro/fakeram_256x64.sv
rtl/lib/macro/fakeram_512x8.sv
rtl/lib/macro/fakeregfile_128x64.sv
rtl/lib/dpk_ram_1p.sv
rtl/lib/dpk_ram_1r1w.sv
-f rtl/mul/mul.f
dv/unit/mul/dpk_mul_tb.sv
dv/chk/dpk_mul_chk.sv
dv/chk/dpk_p4_chk.sv
dv/chk/dpk_p5_chk.sv
dv/chk/dpk_mul_rand_chk.sv
dv/unit/mul/dpk_mul_bind.sv
