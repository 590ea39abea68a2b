[tasks]
idle
ids
cover
bmc

[options]
timeout 1800
idle: mode prove
idle: depth 2
ids: mode prove
ids: depth 2
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 12

[engines]
idle: smtbmc yices
ids: smtbmc bitwuzla
cover: smtbmc yices
bmc: abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL --top tmc_disp_fv tmc_pkg.sv tmc_sched_pkg.sv tmc_fifo.sv tmc_ram_pkg.sv fakeregfile_64x64.sv tmc_ram_1r1w.sv tmc_rr_arb.sv tmc_desc_fetch.sv tmc_dispatch.sv tmc_job_table.sv tmc_ras.sv tmc_sched.sv tmc_disp_fv.sv
prep -top tmc_disp_fv
flatten
cutpoint w:u_sched.wdog_expired
idle: cutpoint w:u_sched.slot_free_valid w:u_sched.slot_free w:u_sched.verify_req_valid w:u_sched.verify_req_slot
idle: chformal -assume -remove n:*m_restart_jobs* n:*m_release_handed*
idle: chformal -assert -remove n:*a_offer_id_free* n:*l_owners_* n:*l_stage* n:*a_offer_dict_* n:*l_dict_count* n:*l_slot_dict* n:*l_dict_queue*
ids: cutpoint w:u_desc_fetch.pf_rd_data
ids: chformal -assert -remove n:*a_offer_big_idle* n:*l_ram_class* n:*l_lane_big* n:a_resv_order n:l_resv_pick n:a_resv_leaves_big n:l_small_held
bmc: chformal -assert -remove n:l_*
memory_map
opt_clean
opt_clean -purge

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
tmc_disp_fv.sv
