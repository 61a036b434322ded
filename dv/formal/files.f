rtl/mtm_pkg.sv
rtl/mtm_sram_sp.sv
rtl/mtm_sram_2p.sv
rtl/mtm_reserve_age.sv
rtl/mtm_reserve_arb.sv
rtl/mtm_reserve_sched.sv
rtl/mtm_reserve_be.sv
rtl/mtm_reserve_frontier.sv
rtl/mtm_reserve.sv
rtl/mtm_pool.sv
rtl/mtm_bankarray.sv
mtm_check_pkg.sv
mtm_formal_ingress.sv
mtm_formal_core.sv
