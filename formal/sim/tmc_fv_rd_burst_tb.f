rtl/tmc_pkg.sv
rtl/common/tmc_fifo.sv
rtl/common/tmc_rr_arb.sv
rtl/common/tmc_reg_slice.sv
rtl/tmc_axi_rd.sv
formal/tmc_rd_burst_fv.sv
formal/sim/tmc_fv_rd_burst_tb.sv
