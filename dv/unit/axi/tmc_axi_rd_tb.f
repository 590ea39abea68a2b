rtl/tmc_pkg.sv
rtl/common/tmc_fifo.sv
rtl/common/tmc_rr_arb.sv
rtl/common/tmc_reg_slice.sv
rtl/tmc_axi_rd.sv
dv/unit/axi/tmc_axi_rd_tb.sv
