[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
bmc: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top tmc_rd_burst_fv --blackboxed-module tmc_ctl --blackboxed-module tmc_sched --blackboxed-module tmc_clane --blackboxed-module tmc_dlane --blackboxed-module tmc_axi_wr fakeram7_128x64.sv fakeram7_256x256.sv fakeram_256x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv tmc_pkg.sv tmc_ram_pkg.sv tmc_secded_pkg.sv tmc_cmf_pkg.sv tmc_dlane_pkg.sv tmc_sched_pkg.sv tmc_fifo.sv tmc_ram_1r1w.sv tmc_ram_sp.sv tmc_reg_slice.sv tmc_rr_arb.sv tmc_secded_dec.sv tmc_secded_enc.sv tmc_axi_rd.sv tmc_axi_wr.sv tmc_cenc.sv tmc_clane.sv tmc_clane_crc.sv tmc_clane_fillq.sv tmc_clane_pack.sv tmc_classify.sv tmc_cmf.sv tmc_cmf_extend.sv tmc_cmf_hash.sv tmc_cmf_measure.sv tmc_cmf_pbuf.sv tmc_cmf_scan.sv tmc_cmf_select.sv tmc_cpl_writer.sv tmc_crc32.sv tmc_ctl.sv tmc_dcopy.sv tmc_dcrc.sv tmc_desc_fetch.sv tmc_dibuf.sv tmc_dispatch.sv tmc_dlane.sv tmc_dobuf.sv tmc_dparse.sv tmc_dsegq.sv tmc_dwrite.sv tmc_job_table.sv tmc_qm_coalesce.sv tmc_queue_mgr.sv tmc_ras.sv tmc_regs.sv tmc_sched.sv tmc_top.sv tmc_rd_burst_fv.sv
prep -top tmc_rd_burst_fv
cutpoint -blackbox
prove: select -set keep n:a_* n:l_* n:*.l_*
cover: select -set keep n:c_*
bmc: select -set keep n:a_*
select -assert-min 1 @keep
select -set drop tmc_rd_burst_fv/* @keep %d
chformal -assert -remove @drop
memory_map
opt_clean
splitcells
opt_clean
select -set coi t:$check %ci*
delete @coi %n
opt_clean

[files]
../rtl/macros/fakeram7_128x64.sv
../rtl/macros/fakeram7_256x256.sv
../rtl/macros/fakeram_256x64.sv
../rtl/macros/fakeregfile_64x64.sv
../rtl/macros/fakeregfile_32x46.sv
../rtl/tmc_pkg.sv
../rtl/common/tmc_ram_pkg.sv
../rtl/common/tmc_secded_pkg.sv
../rtl/tmc_cmf_pkg.sv
../rtl/tmc_dlane_pkg.sv
../rtl/tmc_sched_pkg.sv
../rtl/common/tmc_fifo.sv
../rtl/common/tmc_ram_1r1w.sv
../rtl/common/tmc_ram_sp.sv
../rtl/common/tmc_reg_slice.sv
../rtl/common/tmc_rr_arb.sv
../rtl/common/tmc_secded_dec.sv
../rtl/common/tmc_secded_enc.sv
../rtl/tmc_axi_rd.sv
../rtl/tmc_axi_wr.sv
../rtl/tmc_cenc.sv
../rtl/tmc_clane.sv
../rtl/tmc_clane_crc.sv
../rtl/tmc_clane_fillq.sv
../rtl/tmc_clane_pack.sv
../rtl/tmc_classify.sv
../rtl/tmc_cmf.sv
../rtl/tmc_cmf_extend.sv
../rtl/tmc_cmf_hash.sv
../rtl/tmc_cmf_measure.sv
../rtl/tmc_cmf_pbuf.sv
../rtl/tmc_cmf_scan.sv
../rtl/tmc_cmf_select.sv
../rtl/tmc_cpl_writer.sv
../rtl/tmc_crc32.sv
../rtl/tmc_ctl.sv
../rtl/tmc_dcopy.sv
../rtl/tmc_dcrc.sv
../rtl/tmc_desc_fetch.sv
../rtl/tmc_dibuf.sv
../rtl/tmc_dispatch.sv
../rtl/tmc_dlane.sv
../rtl/tmc_dobuf.sv
../rtl/tmc_dparse.sv
../rtl/tmc_dsegq.sv
../rtl/tmc_dwrite.sv
../rtl/tmc_job_table.sv
../rtl/tmc_qm_coalesce.sv
../rtl/tmc_queue_mgr.sv
../rtl/tmc_ras.sv
../rtl/tmc_regs.sv
../rtl/tmc_sched.sv
../rtl/tmc_top.sv
tmc_rd_burst_fv.sv
