dpk_pkg.sv
dpk_route_align.sv
dpk_fv_reset.sv
dpk_route_align_fv.sv
