-f rtl/tmc_top.f
dv/regs/tmc_regs_header_tb.sv
