-f rtl/macros/macros.f
rtl/common/tmc_ram_pkg.sv
rtl/common/tmc_ram_1r1w.sv
rtl/common/tmc_ram_sp.sv
syn/tmc_ram_trial_one.sv
syn/tmc_ram_trial_bank.sv
