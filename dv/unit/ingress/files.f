rtl/mtm_pkg.sv
rtl/mtm_sram_sp.sv
rtl/mtm_sram_2p.sv
rtl/mtm_ingress_ctfifo.sv
rtl/mtm_ingress_staging.sv
rtl/mtm_ingress.sv
dv/unit/ingress/tb_mtm_ingress.sv
dv/tb/cover/mtm_cover_ingress.sv
