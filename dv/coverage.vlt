`verilator_config
// testbench code is not measured; its cover points are covergroups
coverage_off -file "dv/*"
