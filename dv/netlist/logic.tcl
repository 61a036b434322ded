# The mapped netlist with each standard cell replaced by the logic of its Liberty function,
# flattened, for Verilator, which does not take the kit's cell models. The SRAM macros stay
# instances, simulated by dv/netlist/sram_models.v.
yosys -import

read_liberty -ignore_miss_func $::env(CELL_LIB)
foreach lib [glob $::env(SRAM_LIB)/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty -lib $lib
}
read_verilog $::env(NETLIST)
hierarchy -check -top mtm_top
flatten
opt_clean
write_verilog -noattr $::env(OUT)
