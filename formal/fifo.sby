[tasks]
depth4
depth3
depth1
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
depth4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 --top tmc_fifo_fv tmc_pkg.sv tmc_fifo.sv tmc_fifo_fv.sv
depth3: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=3 --top tmc_fifo_fv tmc_pkg.sv tmc_fifo.sv tmc_fifo_fv.sv
depth1: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=1 --top tmc_fifo_fv tmc_pkg.sv tmc_fifo.sv tmc_fifo_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top tmc_fifo_fv tmc_pkg.sv tmc_fifo.sv tmc_fifo_fv.sv
prep -top tmc_fifo_fv

[files]
../rtl/tmc_pkg.sv
../rtl/common/tmc_fifo.sv
tmc_fifo_fv.sv
