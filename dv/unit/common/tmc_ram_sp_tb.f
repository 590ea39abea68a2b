-f rtl/macros/macros.f
rtl/common/tmc_ram_pkg.sv
rtl/common/tmc_ram_sp.sv
dv/unit/common/tmc_ram_sp_tb.sv
