-f rtl/macros/macros.f
rtl/tmc_pkg.sv
rtl/common/tmc_secded_pkg.sv
rtl/tmc_dlane_pkg.sv
rtl/common/tmc_fifo.sv
rtl/common/tmc_ram_pkg.sv
rtl/common/tmc_ram_1r1w.sv
rtl/common/tmc_secded_enc.sv
rtl/common/tmc_secded_dec.sv
rtl/tmc_crc32.sv
rtl/tmc_dibuf.sv
rtl/tmc_dparse.sv
rtl/tmc_dsegq.sv
rtl/tmc_dcopy.sv
rtl/tmc_dobuf.sv
rtl/tmc_dwrite.sv
rtl/tmc_dcrc.sv
rtl/tmc_dlane.sv
dv/unit/dlane/tmc_dlane_tb.sv
