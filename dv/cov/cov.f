dv/cov/dpk_cov_top.sv
dv/cov/dpk_cov_host.sv
dv/cov/dpk_cov_mul.sv
dv/cov/dpk_cov_mul_ctrl.sv
dv/cov/dpk_cov_samp.sv
dv/cov/dpk_cov_submodn.sv
dv/cov/dpk_cov_dma.sv
dv/cov/dpk_cov_cmp.sv
dv/cov/dpk_cov_kem.sv
dv/cov/dpk_cov_kat.sv
dv/cov/dpk_cov_keysafe.sv
dv/cov/dpk_cov_plan_a.sv
dv/cov/dpk_cov_plan_b.sv
dv/cov/dpk_cov_alarm_edges.sv
dv/cov/dpk_cov_weight_one.sv
dv/cov/dpk_cov_alarm_clear.sv
