[tasks]
charge bmc
busy bmc
order bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G ADDR_BITS=3 -G DATA_BITS=2 -G SSID_BITS=2 -G INDEX_BITS=2 --top tmc_axi_wr_fv tmc_pkg.sv tmc_fifo.sv tmc_rr_arb.sv tmc_reg_slice.sv tmc_axi_wr.sv tmc_axi_wr_fv.sv
prep -top tmc_axi_wr_fv
charge: select -set keep n:a_b_job n:a_b_beat_idx n:a_b_single n:a_aw_id_range n:a_open_total n:*a_open_per_req
busy: select -set keep n:a_busy
order: select -set keep n:a_w_requester n:a_w_last
cover: select -set keep n:c_*
select -assert-min 1 @keep
select -set drop tmc_*_fv/* @keep %d
chformal -assert -remove @drop

[files]
../rtl/tmc_pkg.sv
../rtl/common/tmc_fifo.sv
../rtl/common/tmc_rr_arb.sv
../rtl/common/tmc_reg_slice.sv
../rtl/tmc_axi_wr.sv
tmc_axi_wr_fv.sv
