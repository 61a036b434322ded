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

# worst path into each unit
set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  if {$top eq "mtm_top" && [regexp {^[^/]*u_([a-z_]+)/} $name -> unit]} {
    dict lappend endpoints mtm_$unit $pin
  } else {
    dict lappend endpoints $top $pin
  }
}
dict lappend endpoints port [all_outputs]
dict for {unit pins} $endpoints {
  group_path -name $unit -to $pins
}
report_checks -path_delay max -fields {fanout} -digits 3 > $out_dir/units.txt
