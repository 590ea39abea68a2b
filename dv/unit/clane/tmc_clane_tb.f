-f rtl/macros/macros.f
+define+CLANE_STANDIN
rtl/tmc_pkg.sv
rtl/tmc_cmf_pkg.sv
dv/model/tmc_model_pkg.sv
rtl/common/tmc_fifo.sv
rtl/common/tmc_ram_pkg.sv
rtl/common/tmc_ram_1r1w.sv
rtl/tmc_clane_crc.sv
rtl/tmc_classify.sv
rtl/tmc_cenc.sv
rtl/tmc_clane_pack.sv
rtl/tmc_clane_fillq.sv
rtl/tmc_clane.sv
dv/unit/clane/tmc_cmf_standin.sv
dv/unit/clane/tmc_clane_tb.sv
