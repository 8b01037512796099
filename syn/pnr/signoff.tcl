# ============================================================================
# signoff.tcl : corner timing and routing report of a routed block
# ============================================================================

set ::signoff_file $::env(REPORTS_DIR)/signoff.rpt
set signoff_fd [open $::signoff_file w]
close $signoff_fd

proc signoff_section { title } {
  set fd [open $::signoff_file a]
  puts $fd "\n==== $title"
  close $fd
}

proc signoff_line { text } {
  set fd [open $::signoff_file a]
  puts $fd $text
  close $fd
}

# Worst path of each group, then every failing path up to a limit
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    signoff_section "$check $corner worst"
    report_checks -path_delay $delay -corner $corner -format full \
      -digits 1 >> $::signoff_file
    signoff_section "$check $corner failing"
    report_checks -path_delay $delay -corner $corner -format full \
      -slack_max 0 -group_path_count 50 -endpoint_path_count 1 \
      -digits 1 >> $::signoff_file
  }
}

# Routing: signal nets with two or more pins and no wire
set pinned 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr pinned
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

signoff_section "routing"
signoff_line "signal nets [format %d $pinned]"
signoff_line "unrouted nets [format %d $unrouted]"

# Cells that the netlist keeps: fill, decap and tap cells left out
set physical_only [find_physical_only_masters]
set logic_cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [lsearch -exact $physical_only [[$inst getMaster] getName]] < 0 } {
    incr logic_cells
  }
}

signoff_section "cells"
signoff_line "instances [llength [[ord::get_db_block] getInsts]]"
signoff_line "logic cells [format %d $logic_cells]"
signoff_line "end"
