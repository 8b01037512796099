# ============================================================================
# mps_top.sdc : clock and port constraints, ASAP7 units (ps, fF)
# ============================================================================

set clock_period 2353
set input_max    [expr {0.25 * $clock_period}]
set input_min    50
set output_max   [expr {0.25 * $clock_period}]
set output_min   50
set port_load    10
set port_driver  BUFx2_ASAP7_75t_R

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays count from a virtual clock that stands for the registers of
# the neighbouring units. They sit on the same clock tree, so after the tree
# is built the layout gives this clock the tree's insertion delay as source
# latency. Without it every input would be held against the full insertion
# delay at its capturing register and every output would lose it.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

# Every port but the clock, reset included
set reset_ports [get_ports rst_n]
set port_inputs [all_inputs -no_clocks]
set_input_delay  -max $input_max  -clock clk_ports $port_inputs
set_input_delay  -min $input_min  -clock clk_ports $port_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

# Port load and drive
# An output drives a flop data input of the neighbouring unit (0.5 fF) over
# 50 um of route at 0.19 fF/um, the platform's largest wire capacitance (M4).
# An input is driven by the buffer that the platform's own synthesis assumes.
set_load $port_load [all_outputs]
set_driving_cell -lib_cell $port_driver -pin Y $port_inputs

# rst_n is not timed before placement. At the top it is asserted
# asynchronously and released through the reset synchronizer, and at a unit
# it is the synchronized reset, whose buffer tree only layout builds. The
# layout takes this cut back before the clock tree (syn/pnr/reset_timing.tcl),
# so a unit's reset is timed from there on with the delays above.
set_false_path -from $reset_ports
