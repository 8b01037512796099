# ============================================================================
# synth.tcl : gatesyn run of one top or unit, with timing reports
# ============================================================================

# Arguments as name value pairs: top, sdc, out, threads, and any number of
# list FILE, param NAME=VALUE and lib FILE
set top     ""
set lists   {}
set sdc     ""
set out     ""
set threads 1
set params  {}
set libs    {}

foreach {name value} $argv {
  switch -- $name {
    top     { set top $value }
    list    { lappend lists $value }
    sdc     { set sdc $value }
    out     { set out $value }
    threads { set threads $value }
    param   { lappend params $value }
    lib     { lappend libs $value }
    default { error "synth.tcl: unknown argument $name" }
  }
}
foreach required {top lists sdc out} {
  if {[set $required] eq ""} { error "synth.tcl: $required is not given" }
}

# ----------------------------------------------------------------------------
# Sources and libraries
# ----------------------------------------------------------------------------
set sources {}
foreach list $lists {
  set handle [open $list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line]} { continue }
    lappend sources $line
  }
  close $handle
}

set_thread_count $threads
set_design_rules -same_polarity
foreach lib $libs { read_liberty $lib }

# A unit takes only the build parameters that it declares
set declared {}
foreach source $sources {
  set handle [open $source]
  set text [read $handle]
  close $handle
  if {[regexp "module\\s+$top\\M(.*?)\\);" $text -> header]} {
    foreach {-> parameter} [regexp -all -inline {parameter\s+int\s+(\w+)} $header] {
      lappend declared $parameter
    }
  }
}
set options {}
foreach param $params {
  if {[lsearch -exact $declared [lindex [split $param =] 0]] >= 0} {
    lappend options -parameter $param
  }
}
puts "synth.tcl: $top with [join $options { }]"

read_rtl -top $top {*}$options {*}$sources
read_sdc $sdc

# ----------------------------------------------------------------------------
# Build and reports
# ----------------------------------------------------------------------------
synthesize
file mkdir $out
write_netlist $out/$top.v

report_results
report_cell_usage -flat
report_estimate -path_count 2

# The estimate names the latest path of a timing of the whole (FLOW-046) but
# lists only paths of the modules built apart, so the whole is also reported
# here, before repair and with longer wires than the estimate takes.
report_checks -path_count 3
report_checks -path_count 20 -format end
