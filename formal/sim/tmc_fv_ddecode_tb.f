rtl/tmc_pkg.sv
rtl/tmc_dlane_pkg.sv
rtl/tmc_dparse.sv
rtl/tmc_dsegq.sv
rtl/tmc_dcopy.sv
formal/tmc_ddecode_fv.sv
formal/sim/tmc_fv_ddecode_tb.sv
