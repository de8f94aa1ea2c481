source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/signoff.txt w]

# cells and area without fill and tap cells
set cells 0
set macros 0
set area 0.0
set units [[$block getDb] getDbuPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
}
puts $report [format "cells: %d standard cells, %d macros, area %.1f um2" $cells $macros $area]

# slack per corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $report [format "%s %s: worst slack %.1f ps, total negative slack %.1f ps" \
      $corner $check [worst_slack $side -corner $corner] \
      [total_negative_slack $side -corner $corner]]
  }
}

# paths that end at the outputs, whose hold check stands for the receiver
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $side -to [all_outputs] -corner $corner \
      -sort_by_slack -group_path_count 1] 0]
    if {$path eq ""} {
      puts $report "$corner outputs $check: fail, no path to an output was timed"
    } else {
      puts $report [format "%s outputs %s: worst slack %s ps at %s" $corner $check \
        [sta::format_time [$path slack] 1] [get_full_name [$path pin]]]
    }
  }
}

# routing
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set violations 0
set drc [open $::env(REPORTS_DIR)/5_route_drc.rpt]
foreach line [split [read $drc] "\n"] {
  if {[string match "violation type*" $line]} {
    incr violations
  }
}
close $drc
puts $report "routing: $signal_nets signal nets, $unrouted unrouted, $violations router DRC violations"
close $report

# ports without delays and untimed endpoints
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  > $::env(REPORTS_DIR)/constraint_gaps.txt
