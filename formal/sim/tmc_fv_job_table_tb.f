rtl/tmc_pkg.sv
rtl/tmc_sched_pkg.sv
rtl/common/tmc_rr_arb.sv
rtl/tmc_job_table.sv
formal/tmc_job_table_fv.sv
formal/sim/tmc_fv_job_table_tb.sv
