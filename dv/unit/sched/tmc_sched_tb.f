rtl/tmc_pkg.sv
rtl/tmc_sched_pkg.sv
rtl/common/tmc_rr_arb.sv
rtl/tmc_dispatch.sv
rtl/tmc_job_table.sv
rtl/tmc_ras.sv
rtl/tmc_sched.sv
dv/unit/sched/tmc_sched_tb.sv
