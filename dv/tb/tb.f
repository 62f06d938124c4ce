+incdir+dv/tb
+incdir+dv/tb/kg
-f dv/chk/chk.f
dv/tb/dpk_tb_pkg.sv
dv/tb/dpk_tb_axil_driver.sv
dv/tb/dpk_tb_axi_mem.sv
dv/tb/dpk_tb_entropy.sv
dv/tb/dpk_tb_key_sink.sv
dv/tb/tb_dpk_top.sv
-f dv/cov/cov.f
+define+DPK_MODEL
