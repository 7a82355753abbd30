set report [open $::env(REPORTS_DIR)/signoff.txt w]

# worst slack at each corner
foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.1f" $corner [sta::worst_slack -max -scene $corner]]
  puts $report [format "hold %s %.1f" $corner [sta::worst_slack -min -scene $corner]]
}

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

close $report
