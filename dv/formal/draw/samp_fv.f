dpk_pkg.sv
dpk_hpc1_and.sv
dpk_hpc2_and.sv
dpk_conv_pkg.sv
dpk_conv_delay.sv
dpk_conv_adder.sv
dpk_samp_pkg.sv
dpk_samp_barrett.sv
dpk_samp_bytes.sv
dpk_samp_match.sv
dpk_samp_scale.sv
dpk_samp_resolve.sv
dpk_samp.sv
dpk_fv_reset.sv
dpk_fv_draw_rules.sv
dpk_samp_draw_fv.sv
