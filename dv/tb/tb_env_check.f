rtl/tmc_pkg.sv
dv/model/tmc_model_pkg.sv
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_ctl_if.sv
dv/tb/tb_axi_if.sv
dv/tb/tb_env_check.sv
