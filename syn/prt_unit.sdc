# =============================================================================
# prt_unit.sdc : clock and port constraints for one unit
# =============================================================================

# Clock
create_clock -name core_clk -period 2604 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# Port budgets
# Unit outputs leave registers or a read multiplexer and unit inputs feed
# logic, so an input may arrive 900 ps after the edge and an output must be
# there 1,800 ps before the next one. The two sum to the 2,554 ps between
# uncertainties plus 146 ps for the merge of count strobes and the wires of the
# top. An output may change at the edge, which is what every input assumes,
# and the uncertainty counts at both ends.
set input_max   900
set input_min     0
set output_max 1800
set output_min    0

set unit_inputs [all_inputs -no_clocks]

# Reference of the port delays
# The top balances its clock tree at the registers of all units, so a unit's
# clock pin leads its registers by the latency of its own tree (over 600 ps
# in some units at WC). Ports are therefore timed against the clock as it
# reaches one of the unit's registers, and the budgets of two units add up
# whatever their tree latencies. Before the tree is built this is the clock
# pin.
set reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]

set_input_delay -clock core_clk -max $input_max {*}$reference $unit_inputs
set_input_delay -clock core_clk -min $input_min {*}$reference $unit_inputs
set_output_delay -clock core_clk -max $output_max {*}$reference [all_outputs]
set_output_delay -clock core_clk -min $output_min {*}$reference [all_outputs]

# A path straight from an input to an output has no register in the unit,
# and its share of the period depends on both neighbours. It is timed where
# both ends lie, in the tap bank at one copy or in the top's synthesis.
set_false_path -from $unit_inputs -to [all_outputs]

# Trigger synchronizer
# The trigger is asynchronous and enters the synchronizer wrapper only. The
# flops of its chain must stay side by side, so each stage is given at most
# 300 ps to the next, which keeps over 2.2 ns of the period for settling.
set trigger [get_ports -quiet i_trigger]
if {[llength $trigger] > 0} {
  set_false_path -from $trigger
}
set sync_chain [get_cells -quiet {*u_sync.chain_r*}]
if {[llength $sync_chain] > 0} {
  set_max_delay 300 -from $sync_chain -to $sync_chain
}
