rtl/mtm_pkg.sv
rtl/mtm_egress_pkg.sv
rtl/mtm_egress_fifo.sv
rtl/mtm_egress_out.sv
rtl/mtm_egress_runs.sv
rtl/mtm_egress_ring.sv
rtl/mtm_egress_reader.sv
rtl/mtm_egress.sv
dv/unit/egress/tb_mtm_egress.sv
dv/tb/cover/mtm_cover_egress.sv
