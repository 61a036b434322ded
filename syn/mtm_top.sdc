# Constraints of mtm_top (make synth) and of every unit laid out alone (make pnr).
# Every design here has the clock port clk_i and the reset port rst_ni.

# budgets
set clk_period 15.625
# maximum input delay: the neighbour's clock-to-output and wire, 40% of the period
set in_max_pct 0.40
# maximum output delay: the neighbour's setup and wire, 40% of the period
set out_max_pct 0.40
# minimum input delay: the neighbour's fastest clock-to-output and wire
set in_min 0.10
# hold requirement at every output: the neighbour's hold time; the data must not change
# within this time after the clock edge, so the minimum output delay is its negative
set out_hold 0.20
# input driver and output load (pF)
set in_cell sg13g2_buf_4
set out_load 0.006

set in_max [expr {$in_max_pct * $clk_period}]
set out_max [expr {$out_max_pct * $clk_period}]
set out_min [expr {-$out_hold}]

create_clock -name clk -period $clk_period [get_ports clk_i]

# neighbour budgets
# Ports are assumed to be driven and sampled by flops in the neighbouring block on the same
# clock. The maximum delays keep 40% of the cycle for the neighbour's clock-to-output or setup
# plus the wire, the minimum delays model its fastest launch and its hold time.
set delayed_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $in_max -clock clk $delayed_inputs
set_input_delay -min $in_min -clock clk $delayed_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]
set_driving_cell -lib_cell $in_cell -pin X $delayed_inputs
set_load $out_load [all_outputs]

# reset
# At mtm_top, rst_ni enters mtm_reset_sync asynchronously, so that entry alone is cut. The
# synchronizer's output, and a unit's rst_ni port that stands for it, are released on a clock
# edge and keep every check: recovery and removal at the reset pins, and the paths to outputs.
set reset_sync_input [get_pins -quiet u_reset_sync/rst_ni]
if {[llength $reset_sync_input] > 0} {
  set_false_path -from [get_ports rst_ni] -through $reset_sync_input
}
