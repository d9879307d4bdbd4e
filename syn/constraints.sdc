# =============================================================================
# constraints.sdc
# Clock and port timing of hep_top and its units
# =============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period     2222
set input_delay_max  [expr {$clock_period * 0.4}]
set input_delay_min  50
set output_delay_max [expr {$clock_period * 0.4}]
set output_delay_min -50

# A signal between units may take 40% of the cycle in its sender and 60% in
# its receiver, so the unit budgets add up to one cycle
set unit_output_delay_max [expr {$clock_period - $input_delay_max}]

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# The controller and both MACs launch and capture on clk. Inputs leave 60% of
# the cycle to the first register, and outputs must be valid 40% before the
# edge; the minimum delays cover the neighbours' hold. An output of a unit
# that feeds another unit must be valid 40% after the edge instead. The ports
# of the block keep their names in the unit that drives them.
set data_inputs   [all_inputs -no_clocks]
set block_outputs [get_ports -quiet {pcie_tx_* pcie_rx_ready pcie_np_credit_return mac_tx_* mac0_tx_* mac1_tx_*}]
set_input_delay  -clock clk -max $input_delay_max       $data_inputs
set_input_delay  -clock clk -min $input_delay_min       $data_inputs
set_output_delay -clock clk -max $unit_output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min      [all_outputs]
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk -max $output_delay_max $block_outputs
}

# rst_n is asynchronous and reaches the logic only through the reset
# synchronizer, whose release is timed by its own recovery check. A unit laid
# out alone gets its reset from that synchronizer, so reset_timing.tcl lifts
# this exception once the layout has buffered the net.
set_false_path -from [get_ports rst_n]
