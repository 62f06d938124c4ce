rtl/conv/dpk_conv_pkg.sv
