# Constraints for synthesis, before any layout. They are the block's own, with
# 256 ps of every period held back for placement and wires, so that the slack
# reported is what remains beyond that allowance. The layout reads the block's
# file alone.

source [file join [file dirname [info script]] vt_engine.sdc]

set layout_allowance 256
set_clock_uncertainty -setup [expr {$setup_uncertainty + $layout_allowance}] [get_clocks core_clk]

# The layout times the ports from the clock at one of the unit's flip-flops,
# so the estimate here must not move the registers against the ports by the
# clock tree it expects. A latency of zero keeps the tree out of it.
set_clock_latency 0 [get_clocks core_clk]

# A unit output holds back none of the allowance. Its path is a register and
# the buffers to its port, which the estimate already counts, and the layout
# times it from the unit's own flip-flop.
set_output_delay -max [expr {$output_delay_max - $layout_allowance}] \
  -clock core_clk {*}$port_reference $data_outputs
if {[llength $block_outputs] > 0} {
  set_output_delay -max $block_output_delay_max -clock core_clk {*}$port_reference $block_outputs
}
if {[llength $path_reset_outputs] > 0} {
  set_output_delay -max [expr {$clock_period - $reset_delay_max - $layout_allowance}] \
    -clock core_clk {*}$port_reference $path_reset_outputs
}
