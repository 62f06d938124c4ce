rtl/rs/dpk_rs_pkg.sv
rtl/rs/dpk_rs_zero.sv
rtl/rs/dpk_rs_inc.sv
rtl/rs/dpk_rs_ctrl.sv
rtl/rs/dpk_rs_pub.sv
rtl/rs/dpk_rs_forney.sv
rtl/rs/dpk_rs.sv
