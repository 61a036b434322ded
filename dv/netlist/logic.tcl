# The standard cells as Verilog modules of the logic of their Liberty functions, for
# Verilator, which does not take the kit's cell models (user primitives and specify
# blocks). The SRAM macros are simulated by dv/netlist/sram_models.v.
yosys -import

read_liberty -ignore_miss_func $::env(CELL_LIB)
# no cell may be left as an empty box
select -assert-none =A:blackbox
yosys proc
opt_clean
write_verilog -noattr $::env(OUT)
