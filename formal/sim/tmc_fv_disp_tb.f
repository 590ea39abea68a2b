rtl/tmc_pkg.sv
rtl/tmc_sched_pkg.sv
rtl/common/tmc_fifo.sv
rtl/common/tmc_ram_pkg.sv
-f rtl/macros/macros.f
rtl/common/tmc_ram_1r1w.sv
rtl/common/tmc_rr_arb.sv
rtl/tmc_desc_fetch.sv
rtl/tmc_dispatch.sv
rtl/tmc_job_table.sv
rtl/tmc_ras.sv
rtl/tmc_sched.sv
formal/tmc_disp_fv.sv
formal/sim/tmc_fv_disp_tb.sv
