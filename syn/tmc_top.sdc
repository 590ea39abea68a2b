# units are those of the asap7 libraries: ps and fF

set clock_period 2353
create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Setup margin held back on every path. Synthesis keeps none of its own and
# gives spare time back as area, so without it the deepest paths of the top
# end within a few ps of the edge in every build, and any change elsewhere can
# tip them over. Hold is not affected.
set setup_margin 50
set_clock_uncertainty -setup $setup_margin [get_clocks core_clk]

# port budget
# The fabric and the APB bridge use 20% of the cycle on either side of the
# block. New data reaches an input no sooner than 2% of the cycle after the
# edge, and the receivers of the outputs need 1% of hold. A receiver hold
# of h is written as a minimum output delay of -h.
set input_max  [expr {0.20 * $clock_period}]
set input_min  [expr {0.02 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min [expr {-0.01 * $clock_period}]

set_input_delay -max $input_max -clock core_clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock core_clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# The reset net reaches every register and has no buffer tree before
# placement, so its paths are cut here. The layout flow removes this
# exception once the net is buffered (time_reset.tcl).
set reset_ports [get_ports -quiet i_rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
