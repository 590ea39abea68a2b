[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top tmc_cpl_once_fv tmc_pkg.sv tmc_fifo.sv tmc_cpl_writer.sv tmc_cpl_once_fv.sv
prep -top tmc_cpl_once_fv
memory_map
opt_clean

[files]
../rtl/tmc_pkg.sv
../rtl/common/tmc_fifo.sv
../rtl/tmc_cpl_writer.sv
tmc_cpl_once_fv.sv
