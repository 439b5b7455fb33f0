# Usage: gatesyn tools/synth/synth.tcl TOP OUT_DIR THREADS SDC GOAL EFFORT [-f LIST | FILE]..
# GOAL is "clock" to build for the clock of the constraints, or "speed" to
# find the shortest period. EFFORT is low, medium, high or max. The run exits
# 1 when the clock is missed.

if {[llength $argv] < 7} {
  puts stderr "synth.tcl: expected TOP OUT_DIR THREADS SDC GOAL EFFORT and sources"
  exit 3
}
lassign $argv top out_dir threads sdc_file goal effort
set source_words [lrange $argv 6 end]
if {$goal ni {clock speed}} {
  puts stderr "synth.tcl: unknown goal $goal"
  exit 3
}
if {$effort ni {low medium high max}} {
  puts stderr "synth.tcl: unknown effort $effort"
  exit 3
}
set platform $::env(FLOW_HOME)/platforms/asap7

# SOURCES
proc read_list {list_file} {
  set words {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      lappend words $word
    }
  }
  close $channel
  return $words
}

proc expand_sources {words} {
  set files {}
  set include_dirs {}
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lassign [expand_sources [read_list [lindex $words $index]]] more_files more_dirs
      lappend files {*}$more_files
      lappend include_dirs {*}$more_dirs
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} {
          lappend include_dirs $dir
        }
      }
    } else {
      lappend files $word
    }
    incr index
  }
  return [list $files $include_dirs]
}

lassign [expand_sources $source_words] rtl_files include_dirs
if {[llength $rtl_files] == 0} {
  puts stderr "synth.tcl: no source files for $top"
  exit 3
}

# LIBRARIES
# The standard cells come first because the first library sets the units.
set lib_dir $platform/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_names {2048x39 256x256 256x32 256x34 128x64 64x256 64x28 64x25 64x21}
set macro_libs {}
set macro_lefs {}
foreach name $macro_names {
  lappend macro_libs $lib_dir/fakeram7_$name.lib
  lappend macro_lefs $platform/lef/fakeram7_$name.lef
}
read_liberty {*}$cell_libs {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# WIRES
read_lef $platform/lef/asap7_tech_1x_201209.lef \
  $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs
flow_source $platform/setRC.tcl

# DESIGN
set read_options [list -top $top -define VT_ASAP7_MACROS]
# SYNTH_DEFINES adds size defines for a reduced build of a large unit.
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend read_options -define $define
  }
}
foreach dir $include_dirs {
  lappend read_options -include $dir
}
read_rtl {*}$read_options {*}$rtl_files
set_design_rules -no_loops -same_polarity
set_thread_count $threads
read_sdc $sdc_file
set clock_period [get_property [get_clocks core_clk] period]

# A trade-off of 20 counts 1% of period as worth 20% of area, so the build
# goes for the shortest period and shows the paths that limit it.
# SYNTH_STAGES names a folder for the hints of the equivalence check.
set stage_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  set stage_options [list -stages $::env(SYNTH_STAGES)]
}
if {$goal eq "speed"} {
  synthesize -effort $effort -tradeoff 20 {*}$stage_options
} else {
  synthesize -effort $effort {*}$stage_options
}

# REPORTS
file mkdir $out_dir
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 10 -format full -digits 1 > $out_dir/paths.txt
report_checks -path_count 200 -format end -digits 1 > $out_dir/endpoints.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/limits.txt
write_netlist $out_dir/$top.v

# SUMMARY
proc read_lines {path} {
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

array set result {cells - registers - area -}
foreach line [read_lines $out_dir/results.txt] {
  if {[regexp {^(cells|registers|area) ([0-9.]+)$} $line -> key value]} {
    set result($key) $value
  }
}

# Worst path of the layout estimate. This is the figure that is judged,
# because the timing before repair leaves every wide net unbuffered.
set estimate_slack ""
set estimate_period ""
set estimate_path {}
set depth 0
set in_path 0
foreach line [read_lines $out_dir/estimate.txt] {
  if {[regexp {^Module \S+: period ([0-9.]+)} $line -> period]} {
    if {$estimate_period eq "" || $period > $estimate_period} {
      set estimate_period $period
    }
  }
  if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$} $line -> from to slack]} {
    if {$in_path} {
      lappend estimate_path $depth
    }
    set in_path 0
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
      set estimate_path [list $from $to]
      set in_path 1
      set depth 0
    }
  } elseif {$in_path && [regexp {^\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[0-9]+\s+\S+ \((_|\S)} $line]} {
    incr depth
  } elseif {$in_path && [string trim $line] eq ""} {
    lappend estimate_path $depth
    set in_path 0
  }
}
if {$in_path} {
  lappend estimate_path $depth
}

# Worst path before repair, by ideal clocks and wires by fan-out
set check_path {- - 0}
set depth 0
set from -
set to -
foreach line [read_lines $out_dir/paths.txt] {
  if {[regexp {^Endpoint (\S+), slack} $line -> to]} {
    set depth 0
  } elseif {[regexp {^Startpoint (\S+),} $line -> from]} {
  } elseif {[regexp { -> } $line]} {
    incr depth
  } elseif {[regexp {slack} $line]} {
    set check_path [list $from $to $depth]
    break
  }
}
set check_slack [worst_slack -max]

set channel [open $out_dir/summary.txt w]
puts $channel "top $top"
puts $channel "cells $result(cells)"
puts $channel "registers $result(registers)"
puts $channel "area_um2 $result(area)"
puts $channel "goal $goal"
puts $channel "effort $effort"
puts $channel "clock_period_ps $clock_period"
puts $channel "estimate_period_ps $estimate_period"
puts $channel "estimate_slack_ps $estimate_slack"
puts $channel "estimate_path_from [lindex $estimate_path 0]"
puts $channel "estimate_path_to [lindex $estimate_path 1]"
puts $channel "estimate_path_depth [lindex $estimate_path 2]"
puts $channel [format "check_slack_ps %.1f" $check_slack]
puts $channel "check_path_from [lindex $check_path 0]"
puts $channel "check_path_to [lindex $check_path 1]"
puts $channel "check_path_depth [lindex $check_path 2]"
close $channel

if {$estimate_slack eq "" || $estimate_period eq ""} {
  puts stderr "synth.tcl: no timed path in $top"
  exit 1
}
if {$estimate_period > $clock_period} {
  puts stderr "synth.tcl: $top needs a period of $estimate_period ps"
  exit 1
}
if {$estimate_slack < 0} {
  puts stderr "synth.tcl: $top misses the clock by [expr {-$estimate_slack}] ps"
  exit 1
}
