# Runs after the flow's final report, with the routed parasitics loaded, and
# writes the unit's figures as one key and value a line. A figure that can't
# be taken is written as an error line, which fails the summary.

set summary_path [file join $::env(REPORTS_DIR) 6_unit_summary.rpt]
set summary [open $summary_path w]

proc put_figure {channel key script} {
  if {[catch {uplevel #0 $script} value]} {
    puts $channel "error $key [string map {"\n" " "} $value]"
  } else {
    puts $channel "$key $value"
  }
}

# TIMING AT EACH CORNER
foreach corner $::env(CORNERS) {
  put_figure $summary setup_slack_$corner [list worst_slack -max -corner $corner]
  put_figure $summary hold_slack_$corner [list worst_slack -min -corner $corner]
}

# TIMING AT THE PORTS
# The worst path from the inputs and to the outputs at each corner, which
# shows how much of its port budgets a unit leaves.
proc port_slack {corner delay direction} {
  if {$direction eq "input"} {
    set filter [list -from [all_inputs -no_clocks]]
  } else {
    set filter [list -to [all_outputs]]
  }
  set worst ""
  foreach path_end [find_timing_paths {*}$filter -path_delay $delay -corner $corner \
                      -group_path_count 1 -sort_by_slack] {
    set slack [get_property $path_end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    error "no timed path at the $direction ports"
  }
  return $worst
}

foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    foreach direction {input output} {
      put_figure $summary ${direction}_${kind}_slack_$corner [list port_slack $corner $delay $direction]
    }
  }
}

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isCore] && ![$master isFiller] && [$master getType] ni {CORE_WELLTAP CORE_SPACER}} {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $summary "cells $cell_count"
puts $summary "macros $macro_count"
puts $summary [format "cell_area_um2 %.1f" $cell_area]
puts $summary [format "macro_area_um2 %.1f" $macro_area]

# ROUTING
# A signal net with two or more pins and no wire is unrouted. Macro pins are
# included, so a macro pin that the router could not reach counts here.
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $summary "signal_nets $signal_nets"
puts $summary "unrouted_nets $unrouted_nets"
close $summary
