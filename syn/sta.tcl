set top $::env(TOP)
set out_dir $::env(OUT_DIR)

read_liberty $::env(CELL_LIB)
foreach lib [glob $::env(SRAM_LIB)/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc $::env(SDC_FILE)

# The synchronized reset is one unbuffered net to every flop until placement, so its
# recovery and data paths are cut here and timed once the tree is buffered.
set reset_pin [get_pins -quiet u_reset_sync/rst_no]
if {[llength $reset_pin] > 0} {
  set_false_path -through $reset_pin
}

report_checks -path_delay max -group_path_count 20 -fields {fanout} -digits 3 > $out_dir/paths.txt
report_checks -path_delay max -from [all_registers] -to [all_registers] -fields {fanout} \
  -digits 3 > $out_dir/internal.txt
report_tns -digits 3 > $out_dir/tns.txt
report_wns -digits 3 > $out_dir/wns.txt
report_worst_slack -max -digits 3 > $out_dir/worst.txt

# worst path of each pair of units, the ports counting as one unit
proc unit_of_pin {top name} {
  if {$top eq "mtm_top" && [regexp {^[^/]*u_([a-z_]+)/} $name -> unit]} {
    return mtm_$unit
  }
  return $top
}
set starts [dict create]
foreach cell [all_registers] {
  dict lappend starts [unit_of_pin $top [get_full_name $cell]/] $cell
}
dict set starts port [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set ends [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend ends [unit_of_pin $top [get_full_name $pin]] $pin
}
dict set ends port [all_outputs]
dict for {from from_points} $starts {
  dict for {to to_points} $ends {
    group_path -name "$from>$to" -from $from_points -to $to_points
  }
}
report_checks -path_delay max -fields {fanout} -digits 3 > $out_dir/pairs.txt
