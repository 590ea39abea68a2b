-f rtl/macros/macros.f
rtl/tmc_pkg.sv
rtl/common/tmc_secded_pkg.sv
rtl/tmc_dlane_pkg.sv
rtl/common/tmc_ram_pkg.sv
rtl/common/tmc_ram_1r1w.sv
rtl/common/tmc_secded_enc.sv
rtl/common/tmc_secded_dec.sv
rtl/tmc_dparse.sv
rtl/tmc_dsegq.sv
rtl/tmc_dcopy.sv
rtl/tmc_dobuf.sv
dv/unit/dlane/tmc_dlane_fuzz_tb.sv
