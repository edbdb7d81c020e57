# Timing summary of one flow stage at both corners, written to lbg_sta_summary.txt
source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(LBG_STA_STAGE)
load_design $stage.odb $stage.sdc

# Extracted parasitics after routing, ideal clocks and wire-load free nets before placement
if {$stage ne "1_synth"} {
  set_propagated_clock [all_clocks]
  if {[file exists $::env(RESULTS_DIR)/$stage.spef]} {
    read_spef $::env(RESULTS_DIR)/$stage.spef
  } else {
    estimate_parasitics -placement
  }
}

set path_count 10
set summary [open $::env(REPORTS_DIR)/lbg_sta_summary.txt w]

# Cells and area, without fillers, taps and other physical-only cells
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type ne "CORE"} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
puts $summary "design $::env(DESIGN_NAME) stage $stage"
puts $summary [format "cells %d (macros %d), area %.1f um2" $cells $macros \
    [expr {$area / $dbu / $dbu}]]

# Logic depth counts the cell outputs between the launching point and the endpoint
proc path_depth {path_end} {
  set points [get_property $path_end points]
  set first [get_full_name [get_property [lindex $points 0] pin]]
  set skip [expr {[llength [get_ports -quiet $first]] > 0 ? 1 : 2}]
  set depth 0
  foreach point [lrange $points $skip end] {
    if {[get_property [get_property $point pin] direction] eq "output"} {
      incr depth
    }
  }
  return $depth
}

# Path ends are only valid until the next search, so each list is used up before the next
set failures 0
foreach {corner check} {WC max WC min BC max BC min} {
  set kind [expr {$check eq "max" ? "setup" : "hold"}]
  set tns 0.0
  set violating 0
  foreach path_end [find_timing_paths -corner $corner -path_delay $check \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 0] {
    set slack [get_property $path_end slack]
    if {$slack < 0} {
      set tns [expr {$tns + $slack}]
      incr violating
    }
  }
  incr failures $violating

  set paths [find_timing_paths -corner $corner -path_delay $check -group_path_count $path_count \
      -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    puts $summary "$corner $kind: no constrained path"
    continue
  }
  puts $summary [format "%s %s: worst slack %.1f ps, total negative slack %.1f ps, %d failing endpoints" \
      $corner $kind [get_property [lindex $paths 0] slack] $tns $violating]
  foreach path_end $paths {
    puts $summary [format "  %8.1f ps  depth %3d  %s -> %s" [get_property $path_end slack] \
        [path_depth $path_end] [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
  }
}

# Open nets and router violations after detailed routing. A routed stage without its DRC
# report fails, because a missing report would otherwise read as clean.
if {$stage eq "6_final"} {
  set open_nets 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr open_nets
    }
  }
  puts $summary "detailed route: $open_nets unrouted nets"
  incr failures $open_nets

  set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
  if {[file exists $drc_report]} {
    set handle [open $drc_report r]
    set drc_count [regexp -all -line {^\s*violation type} [read $handle]]
    close $handle
    puts $summary "detailed route: $drc_count DRC violations"
    incr failures $drc_count
  } else {
    puts $summary "detailed route: no DRC report"
    incr failures
  }
}
close $summary

# Full reports of the worst paths
report_checks -corner WC -path_delay max -group_path_count $path_count -fields {fanout cap slew} \
    > $::env(REPORTS_DIR)/lbg_sta_setup_wc.rpt
report_checks -corner WC -path_delay min -group_path_count $path_count \
    > $::env(REPORTS_DIR)/lbg_sta_hold_wc.rpt
report_checks -corner BC -path_delay max -group_path_count $path_count -fields {fanout cap slew} \
    > $::env(REPORTS_DIR)/lbg_sta_setup_bc.rpt
report_checks -corner BC -path_delay min -group_path_count $path_count \
    > $::env(REPORTS_DIR)/lbg_sta_hold_bc.rpt

if {[env_var_equals LBG_STA_STRICT 1] && $failures > 0} {
  puts "lbg_sta: $failures failing endpoints or violations"
  exit 1
}
