rtl/common/tmc_fifo.sv
dv/unit/common/tmc_fifo_tb.sv
