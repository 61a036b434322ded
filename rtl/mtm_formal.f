+define+MTM_BUILD_FORMAL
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
rtl/mtm_egress_pkg.sv
rtl/mtm_egress_fifo.sv
rtl/mtm_egress_out.sv
rtl/mtm_egress_runs.sv
rtl/mtm_egress_ring.sv
rtl/mtm_egress_reader.sv
rtl/mtm_egress.sv
