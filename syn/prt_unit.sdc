# =============================================================================
# prt_unit.sdc : clock and port constraints for one unit
# =============================================================================

# Clock
create_clock -name core_clk -period 2604 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# Ports take the same budget as at the top
set unit_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max 900 $unit_inputs
set_input_delay -clock core_clk -min 100 $unit_inputs
set_output_delay -clock core_clk -max 900 [all_outputs]
set_output_delay -clock core_clk -min 100 [all_outputs]

# The trigger is asynchronous and enters the synchronizer wrapper only
set trigger [get_ports -quiet i_trigger]
if {[llength $trigger] > 0} {
  set_false_path -from $trigger
}
