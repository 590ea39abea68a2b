rtl/common/tmc_secded_pkg.sv
rtl/common/tmc_secded_enc.sv
rtl/common/tmc_secded_dec.sv
dv/unit/common/tmc_secded_tb.sv
