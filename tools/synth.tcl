# =============================================================================
# synth.tcl : gatesyn run for one top and build
# =============================================================================

# Arguments
lassign $argv top name params build out file_list sdc threads
set libs [lrange $argv 8 end]
set overrides {}
if {$params ne "-"} {
  foreach param [split $params ","] {
    lappend overrides -parameter $param
  }
}
if {$build ne "-"} {
  lappend overrides -parameter BUILD=$build
}

# Sources
set files {}
set list_dir [file dirname $file_list]
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "-*" $line] || [string match "macros/*" $line]} {
    continue
  }
  lappend files $line
}

set_thread_count $threads
foreach lib $libs {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $lib
}
read_rtl -top $top {*}$overrides $files
set_reset_inputs i_rst_n
set_design_rules -same_polarity
link_design $top
read_sdc $sdc

# Build
synthesize -stages $out/stages
write_netlist $out/$name.v

# A top with overrides is laid out under its own name
if {$name ne $top} {
  set handle [open $out/$name.v]
  set netlist [read $handle]
  close $handle
  regsub -line "^module $top\\(" $netlist "module ${name}(" netlist
  set handle [open $out/$name.v w]
  puts -nonewline $handle $netlist
  close $handle
}

# Reports
puts "@@ cells"
report_cell_usage
puts "@@ setup"
report_worst_slack -max -digits 1
puts "@@ failing"
report_checks -path_count 200 -slack_max 0 -format end -digits 1
puts "@@ worst"
report_checks -digits 1
puts "@@ estimate"
report_estimate
