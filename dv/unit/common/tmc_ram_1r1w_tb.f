rtl/common/tmc_ram_1r1w.sv
dv/unit/common/tmc_ram_1r1w_tb.sv
