yosys -import
source [file join [file dirname [info script]] map.tcl]

set out_dir [lindex $argv 0]
set units_file [lindex $argv 1]
set netlists_file [lindex $argv 2]

proc read_lines {path} {
  set file [open $path]
  set lines [split [string trim [read $file]] "\n"]
  close $file
  return $lines
}
set units [read_lines $units_file]

read_libraries
read_rtlil $::env(SYN_READ)
hierarchy -top mtm_top

# glue logic of the top alone, with every unit a black box
foreach unit $units {
  blackbox [module_pattern $unit]
}
hierarchy -top mtm_top
synth -top mtm_top -flatten -noabc
map_cells $out_dir

# unit netlists in place of their black boxes
foreach unit $units {
  delete =[module_pattern $unit]
}
foreach netlist [read_lines $netlists_file] {
  read_verilog $netlist
}
hierarchy -check -top mtm_top
check -assert

set lib_args [list -liberty $cell_lib]
foreach lib $sram_libs {
  lappend lib_args -liberty $lib
}
tee -q -o $out_dir/stat.txt stat {*}$lib_args -top mtm_top
tee -q -o $out_dir/stat.json stat -json {*}$lib_args -top mtm_top
write_verilog -noattr -noexpr -nohex -nodec $out_dir/mtm_top.v
