yosys -import

set top [lindex $argv 0]
set out_dir [lindex $argv 1]
set sources [lrange $argv 2 end]

set cell_lib $::env(CELL_LIB)
set sram_libs [glob $::env(SRAM_LIB)/RM_IHPSG13_*_slow_1p08V_125C.lib]
set period_ps $::env(PERIOD_PS)
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set units {mtm_regs mtm_ingress mtm_reserve mtm_bankarray mtm_egress mtm_gate mtm_gate_timebase
  mtm_reset_sync}

# cells and kit macros as black boxes
foreach lib [concat [list $cell_lib] $sram_libs] {
  read_liberty -lib $lib
}

read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions -I rtl {*}$sources --top $top
hierarchy -check -top $top

# units keep their own hierarchy
tee -q -o $out_dir/modules.txt ls
set modules_file [open $out_dir/modules.txt]
foreach line [split [read $modules_file] "\n"] {
  set module [string trim $line]
  regsub {\$.*} $module {} base
  if {$module ne $top && [lsearch -exact $units $base] >= 0} {
    regsub -all {[][]} $module {?} pattern
    setattr -mod -set keep_hierarchy 1 $pattern
  }
}
close $modules_file

synth -top $top -flatten -noabc

# map to the slow corner cells
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr

dfflibmap -liberty $cell_lib {*}$dont_use_args
opt -undriven -purge
abc -liberty $cell_lib -D $period_ps -constr $out_dir/abc.constr {*}$dont_use_args
setundef -zero

# flops named after their outputs
# The yosys prefix is needed because Tcl's own rename command shadows it.
yosys rename -wire -suffix _reg t:sg13g2_df*
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
splitnets -ports
opt_clean -purge
insbuf -buf sg13g2_buf_1 A X
check -assert

# reports
set lib_args [list -liberty $cell_lib]
foreach lib $sram_libs {
  lappend lib_args -liberty $lib
}
tee -q -o $out_dir/stat.txt stat {*}$lib_args -top $top
tee -q -o $out_dir/stat.json stat -json {*}$lib_args -top $top

write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
