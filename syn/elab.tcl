yosys -import

set build [lindex $argv 0]

# kit macros as black boxes
foreach lib [glob $::env(SRAM_LIB)/RM_IHPSG13_*_typ_1p20V_25C.lib] {
  read_liberty -lib $lib
}

read_slang -D SYNTHESIS -I rtl -f rtl/mtm_${build}.f --top mtm_top
hierarchy -check -top mtm_top
yosys proc

# latches, loops, undriven and multiply driven nets
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
check -assert
