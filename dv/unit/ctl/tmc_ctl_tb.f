-f rtl/macros/macros.f
+incdir+dv/unit/ctl
rtl/tmc_pkg.sv
rtl/common/tmc_fifo.sv
rtl/common/tmc_rr_arb.sv
rtl/common/tmc_ram_pkg.sv
rtl/common/tmc_ram_1r1w.sv
rtl/tmc_qm_coalesce.sv
rtl/tmc_queue_mgr.sv
rtl/tmc_desc_fetch.sv
rtl/tmc_cpl_writer.sv
rtl/tmc_regs.sv
rtl/tmc_ctl.sv
dv/unit/ctl/tmc_ctl_tb.sv
