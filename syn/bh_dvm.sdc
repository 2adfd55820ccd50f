# =============================================================================
# bh_dvm.sdc : timing constraints of the DVM node
# =============================================================================

# ASAP7 libraries count time in ps and capacitance in fF

# =============================================================================
# Clock
# =============================================================================
set clock_period 3125

create_clock -name clk -period $clock_period [get_ports clk]

# Mesh clock jitter plus room for what placement adds to the synthesis estimate
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold  20  [get_clocks clk]

# =============================================================================
# Port budgets
# =============================================================================
# The mesh crosspoint launches and captures the mesh, SYSCOREQ, SYSCOACK and
# APB ports in flops on clk. Its wire and gates take one fifth of the period
# on either side of the node.
set port_share   0.20
set input_max    [expr {$clock_period * $port_share}]
set output_max   [expr {$clock_period * $port_share}]

# The crosspoint flop and a short wire at the fast corner
set input_min    50
set output_min   50

set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

# rst_n is synchronous and reaches data pins only, so it is timed as data.
# The straps node_id and rn_strap are timed as data too, so no path of the
# node needs an exception.
set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

# =============================================================================
# Port drive and load
# =============================================================================
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs
