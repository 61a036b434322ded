yosys -import
source [file join [file dirname [info script]] map.tcl]

set out_dir [lindex $argv 0]
set rtl_dir [lindex $argv 1]
set port [lindex $argv 2]
set subunits {mtm_gate_store mtm_gate_check mtm_gate_resolve mtm_gate_exec mtm_gate_guard}

# one gate instance of the large build, its sub-units kept apart
set sources {}
foreach name {mtm_pkg mtm_gate_pkg mtm_sram_2p mtm_gate_store mtm_gate_check mtm_gate_resolve
  mtm_gate_exec mtm_gate_guard mtm_gate} {
  lappend sources $rtl_dir/$name.sv
}

read_libraries
read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions -I $rtl_dir {*}$sources \
  --top mtm_gate -G Port=$port
hierarchy -check -top mtm_gate
yosys proc
opt_clean

tee -q -o $out_dir/modules.txt ls
set modules_file [open $out_dir/modules.txt]
foreach line [split [read $modules_file] "\n"] {
  set module [string trim $line]
  regsub {\$.*} $module {} base
  if {[lsearch -exact $subunits $base] >= 0} {
    setattr -mod -set keep_hierarchy 1 [module_pattern $module]
  }
}
close $modules_file

synth -top mtm_gate -flatten -noabc
map_cells $out_dir
check -assert
tee -q -o $out_dir/stat.txt stat -liberty $cell_lib
