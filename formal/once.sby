[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 18

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top tmc_once_fv tmc_pkg.sv tmc_sched_pkg.sv tmc_fifo.sv tmc_ram_pkg.sv fakeregfile_64x64.sv tmc_ram_1r1w.sv tmc_rr_arb.sv tmc_desc_fetch.sv tmc_dispatch.sv tmc_job_table.sv tmc_ras.sv tmc_sched.sv tmc_once_fv.sv
prep -top tmc_once_fv
flatten
cutpoint w:u_desc_fetch.pf_rd_data
cutpoint w:u_sched.wdog_expired
memory_map
opt_clean

[files]
../rtl/tmc_pkg.sv
../rtl/tmc_sched_pkg.sv
../rtl/common/tmc_fifo.sv
../rtl/common/tmc_ram_pkg.sv
../rtl/macros/fakeregfile_64x64.sv
../rtl/common/tmc_ram_1r1w.sv
../rtl/common/tmc_rr_arb.sv
../rtl/tmc_desc_fetch.sv
../rtl/tmc_dispatch.sv
../rtl/tmc_job_table.sv
../rtl/tmc_ras.sv
../rtl/tmc_sched.sv
tmc_once_fv.sv
