[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top tmc_job_table_fv tmc_pkg.sv tmc_sched_pkg.sv tmc_rr_arb.sv tmc_job_table.sv tmc_job_table_fv.sv
prep -top tmc_job_table_fv
memory_map
opt_clean

[files]
../rtl/tmc_pkg.sv
../rtl/tmc_sched_pkg.sv
../rtl/common/tmc_rr_arb.sv
../rtl/tmc_job_table.sv
tmc_job_table_fv.sv
