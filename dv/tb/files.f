-Idv/tb
-Idv/tb/gate
dv/tb/mtm_tb_pkg.sv
dv/tb/gate/mtm_tb_gate_pkg.sv
dv/tb/tb_top.sv
dv/formal/mtm_check_pkg.sv
dv/formal/mtm_core_checker.sv
dv/formal/mtm_ring_checker.sv
dv/formal/mtm_core_bind.sv
dv/tb/mtm_reserve_checker.sv
dv/tb/cover/mtm_cover_reserve_be.sv
dv/tb/cover/mtm_cover_pool.sv
dv/tb/cover/mtm_cover_gate_exec.sv
dv/tb/cover/mtm_cover_egress.sv
dv/tb/cover/mtm_cover_ingress.sv
dv/tb/cover/mtm_cover_top.sv
