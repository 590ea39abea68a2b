-f rtl/tmc_top.f
dv/model/tmc_model_pkg.sv
+incdir+dv/tb
+incdir+dv/tests
dv/tb/tb_inject_pkg.sv
dv/tb/tb_ram_sp_inject.sv
dv/tb/tb_ram_1r1w_inject.sv
dv/tb/tb_pkg.sv
dv/tests/tmc_tests_pkg.sv
dv/tb/tb_ctl_if.sv
dv/tb/tb_axi_if.sv
dv/tb/tb_axi_burst_check.sv
dv/tb/tb_top.sv
