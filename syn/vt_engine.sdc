# Times are in picoseconds and loads in femtofarads, as in the ASAP7 cell
# libraries. Ports are found by direction, so the file also constrains a unit
# that is synthesized or laid out as its own top.

# CLOCK
set clock_period 2560
set setup_uncertainty 40
set clock_port [get_ports i_clk]

create_clock -name core_clk -period $clock_period $clock_port
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clk]
set_clock_uncertainty -hold 10 [get_clocks core_clk]
set_clock_transition 20 [get_clocks core_clk]

# PORT BUDGETS
# Between two units the driver delivers within a fifth of the period and the
# receiver has the rest, so the two budgets of every boundary add up to one
# period and no path may run from an input straight to an output. The engine's
# own outputs face the host and the PCS, which register them, so they keep a
# fifth of the period beyond the port. The earliest change that an input
# assumes is the earliest that a driver delivers.
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 40
set output_delay_max [expr {$clock_period - $input_delay_max}]
set output_delay_min [expr {-$input_delay_min}]
set block_output_delay_max [expr {0.2 * $clock_period}]

# RESET BUDGETS
# The registers unit drives the path resets through a gate from the block's
# reset, so a reset input arrives at two fifths of the period and that unit
# delivers its path resets by then. A unit on the block's own reset is timed
# as if its reset came as late.
set reset_delay_max [expr {0.4 * $clock_period}]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set block_outputs [get_ports -quiet {o_axil_* o_tx_mii_*}]
set path_reset_outputs [get_ports -quiet {o_tx_rst_n o_rx_rst_n}]
set reset_inputs [get_ports -quiet {i_rst_n i_path_rst_n i_tx_rst_n}]

# CLOCK TREE AT THE PORTS
# The neighbours' registers hang on the same clock tree as the unit's own, so
# the port delays are taken from the clock at the unit's first flip-flop by
# name. After the clock tree every port then carries the tree's insertion
# delay at each corner, and an input's minimum delay covers the clock latency
# of the registers it reaches. A virtual clock would not do, because its
# latency is dropped once the clocks are propagated and one figure can't fit
# both corners. Synthesis finds no flip-flop here and keeps the plain clock
# edge, which is the same under its ideal clock.
set port_reference {}
if {[catch {
  set flop_clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend flop_clock_pins [list [get_full_name $pin] $pin]
    }
  }
  if {[llength $flop_clock_pins] > 0} {
    set first_flop [lindex [lsort -index 0 $flop_clock_pins] 0]
    set port_reference [list -reference_pin [lindex $first_flop 1]]
  }
} message]} {
  puts "port delays taken from the clock edge: $message"
  set port_reference {}
}

set_input_delay -max $input_delay_max -clock core_clk {*}$port_reference $data_inputs
set_input_delay -min $input_delay_min -clock core_clk {*}$port_reference $data_inputs
set_output_delay -max $output_delay_max -clock core_clk {*}$port_reference $data_outputs
set_output_delay -min $output_delay_min -clock core_clk {*}$port_reference $data_outputs
if {[llength $block_outputs] > 0} {
  set_output_delay -max $block_output_delay_max -clock core_clk {*}$port_reference $block_outputs
}
if {[llength $path_reset_outputs] > 0} {
  set_output_delay -max [expr {$clock_period - $reset_delay_max}] -clock core_clk \
    {*}$port_reference $path_reset_outputs
} elseif {[llength $reset_inputs] > 0} {
  set_input_delay -max $reset_delay_max -clock core_clk {*}$port_reference $reset_inputs
}

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# EXCEPTIONS
# The pulse-per-second input is asynchronous to the clock and goes only into
# a two-register synchronizer, so no path from it is timed.
set pps_port [get_ports -quiet i_pps]
if {[llength $pps_port] > 0} {
  set_false_path -from $pps_port
}
