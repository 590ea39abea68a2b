[tasks]
jobs prove
writer prove
follow prove
pasid prove
cover

[options]
prove: mode prove
prove: depth 2
prove: timeout 1800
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
select -assert-count 3 n:l_fifos n:l_jobs n:a_release_held
select -assert-count 4 n:l_bursts n:l_records n:l_beat n:l_slots
select -assert-count 4 n:l_copies n:l_follow n:a_one_record n:a_release_written
select -assert-count 2 n:l_pasid n:a_burst_pasid
jobs: chformal -remove n:l_bursts n:l_records n:l_beat n:l_slots n:l_copies n:l_follow n:a_one_record n:a_release_written n:l_pasid n:a_burst_pasid
writer: chformal -remove n:a_release_held n:l_copies n:l_follow n:a_one_record n:a_release_written n:l_pasid n:a_burst_pasid
writer: chformal -assert2assume n:l_fifos n:l_jobs
follow: chformal -remove n:l_pasid n:a_burst_pasid
follow: chformal -assert2assume n:l_fifos n:l_jobs n:a_release_held n:l_bursts n:l_records n:l_beat n:l_slots
pasid: chformal -remove n:l_copies n:l_follow n:a_one_record n:a_release_written
pasid: chformal -assert2assume n:l_fifos n:l_jobs n:a_release_held n:l_bursts n:l_records n:l_beat n:l_slots
splitcells
splitnets
opt_clean
select -set coi t:$check %ci*
delete @coi %n

[files]
../rtl/tmc_pkg.sv
../rtl/common/tmc_fifo.sv
../rtl/tmc_cpl_writer.sv
tmc_cpl_once_fv.sv
