# =============================================================================
# prt_unit.sdc : clock and port constraints for one unit
# =============================================================================

# Clock
create_clock -name core_clk -period 2604 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# Ports take the same budget as at the top
set unit_inputs [all_inputs -no_clocks]
set reference {}

# A unit whose clock tree is deep faces registers of that same tree, so where
# config.mk sets PORTS_AT_REGISTERS its ports are timed against the clock as
# it reaches one of its registers. Against the clock pin, the tree latency
# would show as a hold violation at every input register.
if {[info exists ::env(PORTS_AT_REGISTERS)] && $::env(PORTS_AT_REGISTERS)} {
  set reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}
set_input_delay -clock core_clk -max 900 {*}$reference $unit_inputs
set_input_delay -clock core_clk -min 100 {*}$reference $unit_inputs
set_output_delay -clock core_clk -max 900 {*}$reference [all_outputs]
set_output_delay -clock core_clk -min 100 {*}$reference [all_outputs]

# The trigger is asynchronous and enters the synchronizer wrapper only
set trigger [get_ports -quiet i_trigger]
if {[llength $trigger] > 0} {
  set_false_path -from $trigger
}
