-f rtl/macros/macros.f
rtl/tmc_pkg.sv
rtl/common/tmc_ram_pkg.sv
rtl/common/tmc_secded_pkg.sv
rtl/tmc_cmf_pkg.sv
rtl/tmc_dlane_pkg.sv
rtl/tmc_sched_pkg.sv
rtl/common/tmc_fifo.sv
rtl/common/tmc_ram_1r1w.sv
rtl/common/tmc_ram_sp.sv
rtl/common/tmc_reg_slice.sv
rtl/common/tmc_rr_arb.sv
rtl/common/tmc_secded_dec.sv
rtl/common/tmc_secded_enc.sv
rtl/tmc_axi_rd.sv
rtl/tmc_axi_wr.sv
rtl/tmc_cenc.sv
rtl/tmc_clane.sv
rtl/tmc_clane_crc.sv
rtl/tmc_clane_fillq.sv
rtl/tmc_clane_pack.sv
rtl/tmc_classify.sv
rtl/tmc_cmf.sv
rtl/tmc_cmf_extend.sv
rtl/tmc_cmf_hash.sv
rtl/tmc_cmf_measure.sv
rtl/tmc_cmf_pbuf.sv
rtl/tmc_cmf_scan.sv
rtl/tmc_cmf_select.sv
rtl/tmc_cpl_writer.sv
rtl/tmc_crc32.sv
rtl/tmc_ctl.sv
rtl/tmc_dcopy.sv
rtl/tmc_dcrc.sv
rtl/tmc_desc_fetch.sv
rtl/tmc_dibuf.sv
rtl/tmc_dispatch.sv
rtl/tmc_dlane.sv
rtl/tmc_dobuf.sv
rtl/tmc_dparse.sv
rtl/tmc_dsegq.sv
rtl/tmc_dwrite.sv
rtl/tmc_job_table.sv
rtl/tmc_qm_coalesce.sv
rtl/tmc_queue_mgr.sv
rtl/tmc_ras.sv
rtl/tmc_regs.sv
rtl/tmc_sched.sv
rtl/tmc_top.sv
