# Routed unit checks

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Time on the extracted wires of the final report
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $::env(FXN_CHECK_OUT) w]
set pass 1

proc put_line { out text } {
  puts $out $text
  puts "unit_checks: $text"
}

# Give the worst slack in ps of the path groups named, or nothing when none of them is timed
proc worst_group_slack { kind corner groups } {
  set worst ""
  foreach end [find_timing_paths -path_delay $kind -corner $corner -path_group $groups \
                 -group_path_count 1] {
    set slack [sta::time_sta_ui [$end slack]]
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
    }
  }
  return $worst
}

# Worst setup and hold slack, and apart from them recovery and removal, at each corner
set async_group asynchronous
set clock_groups [lsearch -inline -all -not -exact [sta::path_group_names] $async_group]
foreach corner $::env(CORNERS) {
  foreach kind {max min} {
    foreach {name groups} [list \
        [expr { $kind eq "max" ? "setup" : "hold" }] $clock_groups \
        [expr { $kind eq "max" ? "recovery" : "removal" }] [list $async_group]] {
      set slack [worst_group_slack $kind $corner $groups]

      # A reset that reaches no timed check leaves the release untimed, so it fails too
      if { $slack eq "" } {
        put_line $out "${name}_slack_$corner none"
        set pass 0
        continue
      }
      put_line $out [format "%s_slack_%s %.1f" $name $corner $slack]
      if { $slack < 0 } {
        set pass 0
        report_checks -path_delay $kind -corner $corner -path_group $groups -group_path_count 3 \
          -fields {slew cap fanout}
      }
    }
  }
}

# Worst slack of reset assertion to the outputs, which the setup figures include.
# Only the outputs whose receivers keep running through a reset have such paths
foreach corner $::env(CORNERS) {
  set slack ""
  foreach end [find_timing_paths -path_delay max -corner $corner -fall_from [get_ports rst_n] \
                 -to [all_outputs] -group_path_count 1] {
    set slack [sta::time_sta_ui [$end slack]]
  }
  if { $slack eq "" } {
    put_line $out "assertion_slack_$corner none"
  } else {
    put_line $out [format "assertion_slack_%s %.1f" $corner $slack]
  }
}

# Count signal nets with pins on two or more cells and no wire
set block [ord::get_db_block]
set signal_nets 0
set open_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr open_nets
  }
}
put_line $out "signal_nets $signal_nets"
put_line $out "unrouted_nets $open_nets"
if { $open_nets > 0 } {
  set pass 0
}

# Count the violations left in the router's report
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set violations 0
if { [file exists $drc_file] } {
  set drc [open $drc_file r]
  while { [gets $drc line] >= 0 } {
    if { [string match "*violation type*" $line] } {
      incr violations
    }
  }
  close $drc
} else {
  set violations -1
  set pass 0
}
put_line $out "route_drc $violations"
if { $violations != 0 } {
  set pass 0
}

# Count cells without fill and taps
set cells 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ne "CORE_WELLTAP" } {
    incr cells
  }
}
put_line $out "cells $cells"

put_line $out [expr { $pass ? "result pass" : "result fail" }]
close $out
