# =============================================================================
# constraints.sdc : clock and port timing for qld_top and its units
# =============================================================================

current_design $::env(DESIGN_NAME)

# -----------------------------------------------------------------------------
# Clock, 450 MHz
# -----------------------------------------------------------------------------
set clk_name      core_clock
set clk_port_name clk_i
set clk_period    2222

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Every port is taken to meet a flop of a neighbouring block on the same
# clock. The maximum gives that block and the top-level route 30 % of the
# cycle. The minimum input delay is the clock-to-output time of an ASAP7 flop
# at the fast corner (about 30 ps) with no logic after it, and the minimum
# output delay of 0 ps allows for a capturing flop placed right at the port.
set in_max  [expr {round($clk_period * 0.30)}]
set in_min  30
set out_max [expr {round($clk_period * 0.30)}]
set out_min 0

# The delays are measured from the clock pin of one of the design's own flops,
# because the neighbour's flop hangs on the same balanced tree. Measured from
# the ideal edge, a port that feeds a flop directly fails hold by the whole
# insertion delay (about 200 ps at WC) once the tree is built. Before clock
# tree synthesis the clock is ideal and the reference adds nothing.
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock $clk_name -reference_pin $port_reference -max $in_max  $data_inputs
set_input_delay  -clock $clk_name -reference_pin $port_reference -min $in_min  $data_inputs
set_output_delay -clock $clk_name -reference_pin $port_reference -max $out_max [all_outputs]
set_output_delay -clock $clk_name -reference_pin $port_reference -min $out_min [all_outputs]
