[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
prove: timeout 900
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top tmc_cpl_once_fv tmc_pkg.sv tmc_fifo.sv tmc_cpl_writer.sv tmc_cpl_once_fv.sv
prep -top tmc_cpl_once_fv
flatten
memory_map
opt_clean

[files]
../rtl/tmc_pkg.sv
../rtl/common/tmc_fifo.sv
../rtl/tmc_cpl_writer.sv
tmc_cpl_once_fv.sv
