rtl/samp/dpk_samp_pkg.sv
rtl/samp/dpk_samp_barrett.sv
rtl/samp/dpk_samp_bytes.sv
rtl/samp/dpk_samp_match.sv
rtl/samp/dpk_samp_scale.sv
rtl/samp/dpk_samp_resolve.sv
rtl/samp/dpk_samp.sv
