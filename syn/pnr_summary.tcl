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
