[tasks]
stall
cycle

[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top tmc_ddecode_fv tmc_pkg.sv tmc_dlane_pkg.sv tmc_dparse.sv tmc_dsegq.sv tmc_dcopy.sv tmc_ddecode_fv.sv
prep -top tmc_ddecode_fv
flatten
cutpoint w:u_dparse.win_r
memory_map
opt_clean
stall: select -set keep n:a_stall n:l_stall_* n:l_parse_* n:l_push_total n:l_queue_* n:l_copy_* n:l_idle n:l_issue_in_page n:a_op_in_page n:g_push
cycle: select -set keep n:a_cycle_bound n:l_cycle_* n:l_stall_len n:l_parse_* n:a_stall n:a_op_in_page
select -assert-min 1 @keep
select -set drop tmc_*_fv/n:a_* tmc_*_fv/n:l_* tmc_*_fv/n:g_* %u %u @keep %d
stall: chformal -assert2assume n:g_push n:l_queue_ends
cycle: chformal -assert2assume n:a_stall n:a_op_in_page
chformal -assert -remove @drop
splitcells
splitnets
opt_clean
select -set coi t:$check %ci*
delete @coi %n
opt_clean

[files]
../rtl/tmc_pkg.sv
../rtl/tmc_dlane_pkg.sv
../rtl/tmc_dparse.sv
../rtl/tmc_dsegq.sv
../rtl/tmc_dcopy.sv
tmc_ddecode_fv.sv
