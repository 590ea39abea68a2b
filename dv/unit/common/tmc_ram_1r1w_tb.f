-f rtl/macros/macros.f
rtl/common/tmc_ram_pkg.sv
rtl/common/tmc_ram_1r1w.sv
dv/unit/common/tmc_ram_1r1w_tb.sv
