yosys -import

set out_dir [lindex $argv 0]
set file_list [lindex $argv 1]

# cells and kit macros as black boxes
foreach lib [concat [list $::env(CELL_LIB)] [glob $::env(SRAM_LIB)/RM_IHPSG13_*_slow_1p08V_125C.lib]] {
  read_liberty -lib $lib
}

read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions -I rtl -f $file_list --top mtm_top
hierarchy -check -top mtm_top

# The yosys prefix is needed because Tcl's own proc command shadows it.
yosys proc
opt_clean
write_rtlil $out_dir/read.il
