# ============================================================================
# mps_top.sdc : clock and port constraints, ASAP7 units (ps)
# ============================================================================

set clock_period 2353
set input_max    [expr {0.25 * $clock_period}]
set input_min    50
set output_max   [expr {0.25 * $clock_period}]
set output_min   50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every port but the clock, reset included
set reset_ports [get_ports rst_n]
set port_inputs [all_inputs -no_clocks]
set_input_delay  -max $input_max  -clock clk $port_inputs
set_input_delay  -min $input_min  -clock clk $port_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_n is not timed before placement. At the top it is asserted
# asynchronously and released through the reset synchronizer, and at a unit
# it is the synchronized reset, whose buffer tree only layout builds. The
# layout takes this cut back before the clock tree (syn/pnr/reset_timing.tcl),
# so a unit's reset is timed from there on with the delays above.
set_false_path -from $reset_ports
