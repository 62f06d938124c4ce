dpk_pkg.sv
dpk_host_pkg.sv
dpk_host_mul.sv
dpk_host_layout_check.sv
dpk_host_param_check.sv
dpk_host_job.sv
dpk_host_ctx.sv
dpk_host_regs.sv
dpk_host_fv.sv
dpk_fv_reset.sv
dpk_host_ring_fv.sv
