set build_dir $::env(SYNTH_BUILD_DIR)
set top $::env(SYNTH_TOP)

# Paths in a file list count from the list's folder under -F and from here under -f. A path
# that is not found there is looked for in the other place, as the elaboration check does.
proc source_path {word args} {
  foreach folder $args {
    set path [file join $folder $word]
    if {[file exists $path]} {
      return $path
    }
  }
  return [file join [lindex $args 0] $word]
}

proc read_file_list {path base} {
  set sources {}
  set defines {}
  set channel [open $path]
  set text [read $channel]
  close $channel
  regsub -all -line {//.*$} $text {} text
  regsub -all -line {^\s*#.*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  set here [file dirname $path]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -F {
        incr i
        set list [source_path [lindex $words $i] $here $base .]
        lassign [read_file_list $list [file dirname $list]] more_sources more_defines
        lappend sources {*}$more_sources
        lappend defines {*}$more_defines
      }
      -f {
        incr i
        lassign [read_file_list [source_path [lindex $words $i] . $here] .] more_sources more_defines
        lappend sources {*}$more_sources
        lappend defines {*}$more_defines
      }
      +define+* {
        lappend defines {*}[lrange [split $word +] 2 end]
      }
      +* - -* {
        error "file list $path: option $word is not handled"
      }
      default {
        lappend sources [source_path $word $base $here .]
      }
    }
  }
  return [list $sources $defines]
}

lassign [read_file_list $::env(SYNTH_FILE_LIST) .] sources defines
lappend defines {*}$::env(SYNTH_DEFINES)

# standard cells go first, because the first library sets the units
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}
foreach lef $::env(SYNTH_LEFS) {
  read_lef $lef
}
set_dont_use $::env(SYNTH_DONT_USE)
set_tie_cells -high $::env(SYNTH_TIEHI) -low $::env(SYNTH_TIELO)
set_port_buffer $::env(SYNTH_PORT_BUFFER)
set_thread_count $::env(SYNTH_THREADS)

set read_options [list -top $top -ignore_assertions]
foreach define $defines {
  lappend read_options -define $define
}
read_rtl {*}$read_options {*}$sources

# voted cells stay modules of their own, so their copies cannot be merged
set_keep_hierarchy $::env(SYNTH_KEEP_MODULES)
set_design_rules -same_polarity -no_loops

read_sdc $::env(SYNTH_SDC)

write_elaborated_rtl -keep_hier $build_dir/reference/$top.v

synthesize -effort $::env(SYNTH_EFFORT) -stages $build_dir/stages

write_netlist $build_dir/netlist/$top.v
report_results > $build_dir/reports/results.txt
report_cell_usage > $build_dir/reports/cells.txt
report_cell_usage -flat > $build_dir/reports/cells_flat.txt
report_design_area > $build_dir/reports/area.txt
report_worst_slack -max -digits 1 > $build_dir/reports/setup_slack.txt
report_checks -path_count 5 -digits 1 > $build_dir/reports/setup_paths.txt
report_estimate -path_count 4 > $build_dir/reports/estimate.txt

# slack at every port
set channel [open $build_dir/reports/port_slack.txt w]
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set slack [get_property $port slack_max]
  if {$slack > 1e29} {
    set slack untimed
  } else {
    set slack [format %.1f $slack]
  }
  puts $channel "[get_property $port direction] [get_full_name $port] $slack"
}
close $channel

# paths through the design and recovery paths
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 5 -digits 1 \
  > $build_dir/reports/through_paths.txt
report_checks -to [all_registers -async_pins] -path_count 3 -digits 1 \
  > $build_dir/reports/recovery_paths.txt
