set cell_lib $::env(CELL_LIB)
set sram_libs [glob $::env(SRAM_LIB)/RM_IHPSG13_*_slow_1p08V_125C.lib]
set map_ps $::env(MAP_PS)
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

proc read_libraries {} {
  global cell_lib sram_libs
  foreach lib [concat [list $cell_lib] $sram_libs] {
    read_liberty -lib $lib
  }
}

# yosys selection pattern of one module name
proc module_pattern {module} {
  regsub -all {[][*?]} $module {?} pattern
  return $pattern
}

# map the generic netlist to the slow corner cells
proc map_cells {out_dir} {
  global cell_lib map_ps dont_use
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

  # The stock script spends most of its time in fraig, scorr and dc2 on the large units, so
  # those passes are left out and structural choices, delay-driven mapping and sizing are kept.
  set script "+strash;&get,-n;&dch,-f;&nf,-D,$map_ps;&put;buffer,-p;upsize,-D,$map_ps;"
  append script "dnsize,-D,$map_ps;stime,-p"
  abc -liberty $cell_lib -constr $out_dir/abc.constr -script $script {*}$dont_use_args
  setundef -zero

  # flops named after their outputs
  # The yosys prefix is needed because Tcl's own rename command shadows it.
  yosys rename -wire -suffix _reg t:sg13g2_df*
  hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
  opt_clean -purge

  # Wires that only alias one another are joined by buffers, and the buffers that drive
  # nothing, which insbuf makes between dangling constant bits, are dropped again.
  insbuf -buf sg13g2_buf_1 A X
  opt_clean -purge
}
