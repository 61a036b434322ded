set unit $::env(UNIT)
set out_dir $::env(OUT_DIR)

define_corners slow fast
read_liberty -corner slow $::env(CELL_LIB)
read_liberty -corner fast $::env(CELL_LIB_FAST)
foreach lib [glob $::env(SRAM_LIB)/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty -corner slow $lib
}
foreach lib [glob $::env(SRAM_LIB)/RM_IHPSG13_*_fast_1p32V_m55C.lib] {
  read_liberty -corner fast $lib
}
read_verilog $out_dir/netlist.v
# OpenSTA keeps the brackets of an escaped Verilog name escaped
link_design [string map {[ \\[ ] \\]} $unit]

# The synchronizer's own rst_ni is the reset as asserted outside, with no timing relation to
# clk_i; its release is timed at rst_no. Every other unit's rst_ni is that release and is
# buffered like the whole build's.
source [file join [file dirname [info script]] reset_tree.tcl]
set asynchronous_reset [regexp {^mtm_reset_sync\$} $unit]
if {!$asynchronous_reset} {
  buffer_reset_tree [[[sta::find_pin rst_ni] term] net]
}
read_sdc $::env(SDC_FILE)
if {$asynchronous_reset} {
  set_false_path -from [get_ports rst_ni]
}

# The port delays of the constraints are the neighbour's share of the cycle, so a path that
# meets them stays inside this unit's own share. The budgets are timed at the slow corner.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set registers_in [all_registers -data_pins]
set registers_out [all_registers -clock_pins]

proc report_from_inputs {inputs to file} {
  if {[llength $inputs] == 0} {
    set channel [open $file w]
    puts $channel "No paths found."
    close $channel
  } else {
    report_checks -path_delay max -scenes slow -from $inputs -to $to -fields {fanout} -digits 3 \
      > $file
  }
}

report_from_inputs $inputs $registers_in $out_dir/budget_in.txt
report_checks -path_delay max -scenes slow -from $registers_out -to [all_outputs] \
  -fields {fanout} -digits 3 > $out_dir/budget_out.txt
report_from_inputs $inputs [all_outputs] $out_dir/budget_through.txt

# release of rst_ni at both corners: recovery and removal at every reset pin, paths to outputs
if {!$asynchronous_reset} {
  report_reset $out_dir/reset.txt $out_dir/reset_paths.txt [list -from [get_ports rst_ni]]
}
