# =============================================================================
# prt_unit_pre.sdc : unit constraints before placement, data pins only
# =============================================================================

source [file join [file dirname [info script]] prt_unit.sdc]

# The reset net is unbuffered until placement, so it is timed only after it
set_false_path -from [get_ports i_rst_n]
