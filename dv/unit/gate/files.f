rtl/mtm_pkg.sv
rtl/mtm_gate_pkg.sv
rtl/mtm_sram_2p.sv
rtl/mtm_gate_timebase.sv
rtl/mtm_gate_store.sv
rtl/mtm_gate_check.sv
rtl/mtm_gate_resolve.sv
rtl/mtm_gate_exec.sv
rtl/mtm_gate_guard.sv
rtl/mtm_gate.sv
dv/unit/gate/tb_mtm_gate_slow.sv
dv/unit/gate/tb_mtm_gate.sv
dv/tb/cover/mtm_cover_gate_exec.sv
