rtl/mtm_pkg.sv
rtl/mtm_sram_sp.sv
rtl/mtm_bankarray.sv
dv/unit/bankarray/tb_mtm_bankarray.sv
