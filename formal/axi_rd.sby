[tasks]
route pdr
order kind
counts kind
cover

[options]
pdr: mode prove
kind: mode prove
kind: depth 4
cover: mode cover
cover: depth 14

[engines]
pdr: abc pdr
kind: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G ADDR_BITS=3 -G DATA_BITS=2 -G SSID_BITS=2 --top tmc_axi_rd_fv tmc_pkg.sv tmc_fifo.sv tmc_rr_arb.sv tmc_reg_slice.sv tmc_axi_rd.sv tmc_axi_rd_fv.sv
prep -top tmc_axi_rd_fv
route: select -set keep n:a_beat_route n:a_beat_payload n:a_ar_id_range
order: select -set keep n:a_ar_order n:a_beat_job n:*a_open_per_req n:l_* n:g_lemma*
counts: select -set keep n:a_open_total n:*a_open_per_req n:l_total n:l_total_cap n:l_slice n:l_r_known n:l_r_id n:g_lemma*
cover: select -set keep n:c_*
select -assert-min 1 @keep
select -set drop tmc_*_fv/* @keep %d
chformal -assert -remove @drop

[files]
../rtl/tmc_pkg.sv
../rtl/common/tmc_fifo.sv
../rtl/common/tmc_rr_arb.sv
../rtl/common/tmc_reg_slice.sv
../rtl/tmc_axi_rd.sv
tmc_axi_rd_fv.sv
