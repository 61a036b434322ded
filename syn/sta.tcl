set top $::env(TOP)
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
read_verilog $out_dir/$top.v
link_design $top

# synchronized reset, buffered before it is timed
source [file join [file dirname [info script]] reset_tree.tcl]
set reset_pin [get_pins u_reset_sync/rst_no]
buffer_reset_tree [get_nets -of_objects $reset_pin]
read_sdc $::env(SDC_FILE)

report_checks -path_delay max -scenes slow -group_path_count 20 -fields {fanout} -digits 3 > $out_dir/paths.txt
report_checks -path_delay max -scenes slow -from [all_registers] -to [all_registers] -fields {fanout} \
  -digits 3 > $out_dir/internal.txt
report_tns -digits 3 > $out_dir/tns.txt
report_wns -digits 3 > $out_dir/wns.txt
report_worst_slack -max -digits 3 > $out_dir/worst.txt

# release of the synchronized reset at both corners: recovery and removal at every reset pin,
# paths to outputs
report_reset $out_dir/reset.txt $out_dir/reset_paths.txt [list -through $reset_pin]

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
report_checks -path_delay max -scenes slow -fields {fanout} -digits 3 > $out_dir/pairs.txt
