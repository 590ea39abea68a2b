rtl/tmc_pkg.sv
rtl/common/tmc_fifo.sv
rtl/common/tmc_rr_arb.sv
rtl/common/tmc_reg_slice.sv
rtl/tmc_axi_rd.sv
rtl/tmc_axi_wr.sv
formal/tmc_axi_rd_fv.sv
formal/tmc_axi_wr_fv.sv
formal/sim/tmc_fv_axi_tb.sv
