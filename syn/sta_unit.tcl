set unit $::env(UNIT)
set out_dir $::env(OUT_DIR)

read_liberty $::env(CELL_LIB)
foreach lib [glob $::env(SRAM_LIB)/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
# OpenSTA keeps the brackets of an escaped Verilog name escaped
link_design [string map {[ \\[ ] \\]} $unit]
read_sdc $::env(SDC_FILE)

# The port delays of the constraints are the neighbour's share of the cycle, so a path that
# meets them stays inside this unit's own share.
set inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set registers_in [all_registers -data_pins]
set registers_out [all_registers -clock_pins]

# a unit with only clock and reset inputs (the reset synchronizer) has no input paths
proc report_from_inputs {inputs to file} {
  if {[llength $inputs] == 0} {
    set channel [open $file w]
    puts $channel "No paths found."
    close $channel
  } else {
    report_checks -path_delay max -from $inputs -to $to -fields {fanout} -digits 3 > $file
  }
}

report_from_inputs $inputs $registers_in $out_dir/budget_in.txt
report_checks -path_delay max -from $registers_out -to [all_outputs] -fields {fanout} -digits 3 \
  > $out_dir/budget_out.txt
report_from_inputs $inputs [all_outputs] $out_dir/budget_through.txt
