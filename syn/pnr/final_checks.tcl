# POST_FINAL_REPORT_TCL of a Montuno-TM unit: the figures that syn/pnr/report.py reads, in
# $REPORTS_DIR/mtm_final.rpt, after the flow's extraction of the routed design.
# Lines: "key value ..." with times in ns.

set out [open $::env(REPORTS_DIR)/mtm_final.rpt w]

proc path_line {out key path} {
  if {$path eq ""} {
    puts $out "$key none"
    return
  }
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $out [format "%s %.3f %s %s" $key $slack $start $end]
}

# Recovery and removal are counted with setup and hold, so the setup and hold lines cover the
# release of rst_ni as well. They also have lines of their own, and so has the reset's path to
# an output (mtm_ingress drives s_axis_tready_o from it).
set sta_recovery_removal_checks_enabled 1
foreach name $::env(CORNERS) {
  path_line $out "setup $name" \
    [lindex [find_timing_paths -path_delay max -corner $name -sort_by_slack] 0]
  path_line $out "hold $name" \
    [lindex [find_timing_paths -path_delay min -corner $name -sort_by_slack] 0]
  path_line $out "recovery $name" [lindex [find_timing_paths -path_delay max -corner $name \
    -path_group asynchronous -sort_by_slack] 0]
  path_line $out "removal $name" [lindex [find_timing_paths -path_delay min -corner $name \
    -path_group asynchronous -sort_by_slack] 0]
  foreach delay {max min} {
    path_line $out "reset_output $delay $name" [lindex [find_timing_paths \
      -from [get_ports rst_ni] -to [all_outputs] -path_delay $delay -corner $name \
      -sort_by_slack] 0]
  }
}

# signal nets with two or more pins, and how many of them have routing
set block [ord::get_db_block]
set nets 0
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  set wire [$net getWire]
  if {$wire ne "NULL" && $wire ne ""} {
    incr routed
  } else {
    lappend unrouted [$net getName]
  }
}
puts $out "nets $nets routed $routed"
foreach name [lrange $unrouted 0 19] {
  puts $out "unrouted $name"
}

# cells, macros, area
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * \
    [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set die [$block getDieArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set die_w [ord::dbu_to_microns [$die dx]]
set die_h [ord::dbu_to_microns [$die dy]]
puts $out [format "cells %d area %.1f" $cells $cell_area]
puts $out [format "macros %d area %.1f" $macros $macro_area]
puts $out [format "die %.2f %.2f core_area %.1f utilization %.4f" $die_w $die_h $core_area \
  [expr {($cell_area + $macro_area) / $core_area}]]
close $out
