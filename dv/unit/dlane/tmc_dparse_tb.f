rtl/tmc_pkg.sv
rtl/tmc_dlane_pkg.sv
rtl/tmc_dparse.sv
dv/unit/dlane/tmc_dparse_tb.sv
