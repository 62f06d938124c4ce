-f rtl/lib/lib.f
-f rtl/lib/macro/macro.f
-f rtl/conv/conv.f
-f rtl/mul/mul.f
dv/unit/mul/dpk_mul_tb.sv
dv/chk/dpk_mul_chk.sv
dv/chk/dpk_p4_chk.sv
dv/chk/dpk_p5_chk.sv
dv/chk/dpk_mul_rand_chk.sv
dv/chk/dpk_mul_gate_chk.sv
dv/unit/mul/dpk_mul_bind.sv
