# Constraints for synthesis, before any layout. They are the block's own, with
# 256 ps of every period held back for placement and wires, so that the slack
# reported is what remains beyond that allowance. The layout reads the block's
# file alone.

source [file join [file dirname [info script]] vt_engine.sdc]

set layout_allowance 256
set_clock_uncertainty -setup [expr {$setup_uncertainty + $layout_allowance}] [get_clocks core_clk]
