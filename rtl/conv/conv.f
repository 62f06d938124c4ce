rtl/conv/dpk_conv_pkg.sv
rtl/conv/dpk_conv_delay.sv
rtl/conv/dpk_conv_adder.sv
rtl/conv/dpk_conv_submodn.sv
rtl/conv/dpk_conv_b2a.sv
rtl/conv/dpk_conv_a2b.sv
rtl/conv/dpk_conv_reduce.sv
rtl/conv/dpk_conv.sv
