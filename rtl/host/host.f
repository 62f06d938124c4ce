rtl/host/dpk_host_pkg.sv
rtl/host/dpk_host_mul.sv
rtl/host/dpk_host_layout_check.sv
rtl/host/dpk_host_param_check.sv
rtl/host/dpk_host_ctx.sv
rtl/host/dpk_host_regs.sv
rtl/host/dpk_host_axil.sv
rtl/host/dpk_host_key_count.sv
rtl/host/dpk_host_job.sv
rtl/host/dpk_host.sv
