rtl/mtm_pkg.sv
rtl/mtm_sram_2p.sv
rtl/mtm_pool.sv
dv/unit/pool/tb_mtm_pool.sv
dv/tb/cover/mtm_cover_pool.sv
