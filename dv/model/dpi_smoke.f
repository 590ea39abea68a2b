rtl/tmc_pkg.sv
dv/model/tmc_model_pkg.sv
dv/model/dpi_smoke_tb.sv
