set report [open $::env(REPORTS_DIR)/signoff.txt w]

# worst slack at each corner
foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.1f" $corner [sta::worst_slack -max -scene $corner]]
  puts $report [format "hold %s %.1f" $corner [sta::worst_slack -min -scene $corner]]
}

# ports without a minimum or a maximum delay, one line each and one per kind
set port_file $::env(REPORTS_DIR)/port_delays.txt
check_setup -verbose -no_input_delay -no_output_delay > $port_file
set channel [open $port_file]
set lines [llength [regexp -all -inline -line {^.*\S.*$} [read $channel]]]
close $channel
puts $report "undelayed $lines"

# signal nets with two pins or more and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# router violations
set violations 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file]
  foreach line [split [read $channel] \n] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr violations
    }
  }
  close $channel
  puts $report "drc $violations"
} else {
  puts $report "drc none"
}

# cells and area, without fill, decap and tap cells
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type in {CORE_SPACER CORE_WELLTAP} || [string match ENDCAP* $type]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]

close $report
