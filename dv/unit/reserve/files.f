rtl/mtm_pkg.sv
rtl/mtm_reserve_age.sv
rtl/mtm_reserve_sched.sv
rtl/mtm_reserve_be.sv
rtl/mtm_reserve_arb.sv
rtl/mtm_reserve_frontier.sv
rtl/mtm_reserve.sv
rtl/mtm_sram_2p.sv
rtl/mtm_pool.sv
dv/unit/reserve/tb_mtm_reserve.sv
dv/tb/mtm_reserve_checker.sv
dv/tb/cover/mtm_cover_reserve_be.sv
dv/tb/cover/mtm_cover_pool.sv
