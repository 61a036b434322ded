yosys -import
source [file join [file dirname [info script]] map.tcl]

set out_dir [lindex $argv 0]
set top [lindex $argv 1]
set subunits {mtm_reserve_be mtm_reserve_sched mtm_reserve_age mtm_reserve_arb mtm_reserve_frontier
  mtm_egress_reader mtm_egress_ring mtm_egress_runs mtm_egress_fifo mtm_egress_out
  mtm_ingress_ctfifo mtm_ingress_staging
  mtm_gate_store mtm_gate_check mtm_gate_resolve mtm_gate_exec mtm_gate_guard}

read_libraries
read_rtlil $::env(SYN_READ)
hierarchy -top $top

# sub-units keep their own hierarchy, which keeps each abc run small
tee -q -o $out_dir/modules.txt ls
set modules_file [open $out_dir/modules.txt]
foreach line [split [read $modules_file] "\n"] {
  set module [string trim $line]
  regsub {\$.*} $module {} base
  if {$module ne $top && [lsearch -exact $subunits $base] >= 0} {
    setattr -mod -set keep_hierarchy 1 [module_pattern $module]
  }
}
close $modules_file

synth -top $top -flatten -noabc
map_cells $out_dir
check -assert
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
