rtl/tmc_pkg.sv
rtl/common/tmc_fifo.sv
rtl/tmc_cpl_writer.sv
formal/tmc_cpl_once_fv.sv
formal/sim/tmc_fv_cpl_once_tb.sv
