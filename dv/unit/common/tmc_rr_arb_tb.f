rtl/common/tmc_rr_arb.sv
dv/unit/common/tmc_rr_arb_tb.sv
