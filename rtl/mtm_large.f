rtl/mtm_pkg.sv
rtl/mtm_gate_pkg.sv
rtl/mtm_sram_sp.sv
rtl/mtm_sram_2p.sv
rtl/mtm_reset_sync.sv
rtl/mtm_regs_counter.sv
rtl/mtm_regs_watermark.sv
rtl/mtm_regs.sv
rtl/mtm_ingress_ctfifo.sv
rtl/mtm_ingress_staging.sv
rtl/mtm_ingress.sv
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
rtl/mtm_gate_timebase.sv
rtl/mtm_gate_store.sv
rtl/mtm_gate_check.sv
rtl/mtm_gate_resolve.sv
rtl/mtm_gate_exec.sv
rtl/mtm_gate_guard.sv
rtl/mtm_gate.sv
rtl/mtm_top.sv
