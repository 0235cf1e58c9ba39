# =============================================================================
# prt_top.sdc : clock and port constraints for sign-off timing
# =============================================================================

# Clock
create_clock -name core_clk -period 2604 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# Ports
# These face the converters and the host bus, not another unit. A unit input
# that a top input drives is timed at the same latest and an earlier first
# arrival, and a unit output that reaches a top output is due earlier and held
# longer than the top asks.
set sync_inputs [get_ports {i_adc_* i_axil_* i_axi_* i_rst_n}]
set_input_delay -clock core_clk -max 900 $sync_inputs
set_input_delay -clock core_clk -min 100 $sync_inputs
set_output_delay -clock core_clk -max 900 [all_outputs]
set_output_delay -clock core_clk -min 100 [all_outputs]

# Trigger synchronizer
# The trigger is asynchronous and enters the synchronizer wrapper only. The
# flops of its chain must stay side by side, so each stage is given at most
# 300 ps to the next, which keeps over 2.2 ns of the period for settling.
set_input_delay -clock core_clk -max 0 [get_ports i_trigger]
set_input_delay -clock core_clk -min 0 [get_ports i_trigger]
set_false_path -from [get_ports i_trigger]
set sync_chain [get_cells -quiet {*u_sync.chain_r*}]
if {[llength $sync_chain] > 0} {
  set_max_delay 300 -from $sync_chain -to $sync_chain
}
