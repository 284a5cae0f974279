# =============================================================================
# constraint.sdc : one 400 MHz clock and port delays for osd
# =============================================================================

# -----------------------------------------------------------------------------
# Clock (times in ps)
# -----------------------------------------------------------------------------
set clk_name          clk
set clk_port_name     clk
set clk_period        2500
set clk_uncertainty   50

set in_delay_max      500
set in_delay_min      50
set out_delay_max     500
set out_delay_min     -50

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty $clk_uncertainty [get_clocks $clk_name]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]

set_input_delay  -max $in_delay_max  -clock $clk_name $data_inputs
set_input_delay  -min $in_delay_min  -clock $clk_name $data_inputs
set_output_delay -max $out_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $out_delay_min -clock $clk_name [all_outputs]
