# =============================================================================
# prt_unit.sdc : clock and port constraints for one unit
# =============================================================================

# Clock
set uncertainty 50
create_clock -name core_clk -period 2604 [get_ports i_clk]
set_clock_uncertainty $uncertainty [get_clocks core_clk]

# Port budgets
# Unit outputs leave registers or a read multiplexer and unit inputs feed
# logic, so an input may arrive 900 ps after the edge and an output must be
# there 1,800 ps before the next one. The two sum to the 2,554 ps between
# uncertainties plus 146 ps for the merge of count strobes and the wires of the
# top. An output holds for 50 ps after the edge, which is what every input
# assumes.
set input_max   900
set input_min    50
set output_max 1800
set output_min  -50
set glue        146

set unit_inputs [all_inputs -no_clocks]

# Reference of the port delays
# A unit whose clock tree is deep faces registers of that same tree, so where
# config.mk sets PORTS_AT_REGISTERS its ports are timed against the clock as
# it reaches one of its registers. Against the clock pin, the tree latency
# would show as a hold violation at every input register. Budgets then add up
# only if the top brings that register and the clock pin of every other unit
# to the same edge, as it would for the insertion delay of a hard block.
set reference {}
if {[info exists ::env(PORTS_AT_REGISTERS)] && $::env(PORTS_AT_REGISTERS)} {
  set reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

set_input_delay -clock core_clk -max $input_max {*}$reference $unit_inputs
set_input_delay -clock core_clk -min $input_min {*}$reference $unit_inputs
set_output_delay -clock core_clk -max $output_max {*}$reference [all_outputs]
set_output_delay -clock core_clk -min $output_min {*}$reference [all_outputs]

# A path from an input straight to an output spends the glue allowance of the
# top. The port delays count in a max delay, so they are added to it.
set_max_delay [expr {$input_max + $output_max + $uncertainty + $glue}] \
  -from $unit_inputs -to [all_outputs]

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
