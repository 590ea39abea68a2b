-f rtl/macros/macros.f
rtl/tmc_pkg.sv
rtl/common/tmc_secded_pkg.sv
rtl/tmc_cmf_pkg.sv
rtl/common/tmc_ram_pkg.sv
rtl/common/tmc_ram_sp.sv
rtl/common/tmc_ram_1r1w.sv
rtl/common/tmc_secded_enc.sv
rtl/common/tmc_secded_dec.sv
rtl/common/tmc_fifo.sv
rtl/tmc_cmf_pbuf.sv
rtl/tmc_cmf_scan.sv
rtl/tmc_cmf_hash.sv
rtl/tmc_cmf_measure.sv
rtl/tmc_cmf_extend.sv
rtl/tmc_cmf_select.sv
rtl/tmc_cmf.sv
rtl/tmc_cenc.sv
dv/unit/cmf/tmc_cmf_tb.sv
