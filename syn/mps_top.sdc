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

# Data ports
set data_inputs [get_ports {s_axis_tvalid* s_axis_tdata* s_axis_tkeep* s_axis_tlast* s_axis_tuser*
                             m_axis_tready* psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_n is asserted asynchronously and released through the reset
# synchronizer, so it has no timing relation to clk at the port.
set_false_path -from [get_ports rst_n]
