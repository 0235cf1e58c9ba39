# =============================================================================
# signoff.tcl : per-corner slack and route status of a finished layout
# =============================================================================

# Layout
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_def $::env(RESULTS_DIR)/6_final.def
read_sdc $::env(RESULTS_DIR)/6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Slack by corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts [format "signoff corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Nets without wires
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts "signoff unrouted $open_nets"

# Ports without a minimum or a maximum delay, from the written constraints
set delays [dict create]
set handle [open $::env(RESULTS_DIR)/6_final.sdc]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^set_(?:input|output)_delay .* -(min|max) .*\[get_ports \{([^ ]+)\}\]$} $line -> kind port]} {
    dict set delays "$port $kind" 1
  }
}
close $handle
set undelayed 0
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND} || $name eq "i_clk"} {
    continue
  }
  foreach kind {min max} {
    if {![dict exists $delays "$name $kind"]} {
      incr undelayed
    }
  }
}
puts "signoff undelayed $undelayed"

# Worst paths by corner
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay min -format end -group_path_count 5
  report_checks -corner $corner -path_delay max -format end -group_path_count 5
}
