rtl/tmc_pkg.sv
rtl/common/tmc_fifo.sv
rtl/common/tmc_reg_slice.sv
formal/tmc_fifo_fv.sv
formal/tmc_reg_slice_fv.sv
formal/sim/tmc_fv_common_tb.sv
