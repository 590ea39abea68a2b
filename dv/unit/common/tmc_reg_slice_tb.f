rtl/common/tmc_reg_slice.sv
dv/unit/common/tmc_reg_slice_tb.sv
