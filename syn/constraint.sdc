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

# Ports are timed against a virtual clock that stands for the clock of the
# neighbouring unit. Its latency is the insertion delay at BC of the tree
# that layout built for osd_ctx, the smallest measured so far. The same
# value is the ideal latency of clk, so both ends of a port path carry it
# until clock tree synthesis, and afterwards clk has its real latency while
# the virtual clock, which cannot be propagated, keeps this one.
set port_clk_name     clk_port
set port_latency      68

# The neighbour drives a port from a flop at the earliest, so the minimum
# input delay is the fastest clock-to-output of the sequential library at BC
# (DFFHQNx1, 32.2 ps at the smallest slew and load). An output is held to
# the same figure from this side. The hold uncertainty is counted on the
# receiving input, so the minimum output delay returns it.
set clk_to_out_min    32

set in_delay_max      500
set in_delay_min      $clk_to_out_min
set out_delay_max     500
set out_delay_min     [expr {$clk_uncertainty - $clk_to_out_min}]

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
create_clock -name $port_clk_name -period $clk_period
set_clock_latency $port_latency [get_clocks [list $clk_name $port_clk_name]]
set_clock_uncertainty $clk_uncertainty [get_clocks [list $clk_name $port_clk_name]]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]

set_input_delay  -max $in_delay_max  -clock $port_clk_name $data_inputs
set_input_delay  -min $in_delay_min  -clock $port_clk_name $data_inputs
set_output_delay -max $out_delay_max -clock $port_clk_name [all_outputs]
set_output_delay -min $out_delay_min -clock $port_clk_name [all_outputs]
