rtl/mtm_pkg.sv
rtl/mtm_gate_pkg.sv
rtl/mtm_sram_2p.sv
rtl/mtm_gate_timebase.sv
rtl/mtm_gate_guard.sv
dv/unit/gate_slow/tb_mtm_gate_slow.sv
