[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top tmc_reg_slice_fv tmc_reg_slice.sv tmc_reg_slice_fv.sv
prep -top tmc_reg_slice_fv

[files]
../rtl/common/tmc_reg_slice.sv
tmc_reg_slice_fv.sv
