rtl/mtm_pkg.sv
rtl/mtm_reset_sync.sv
rtl/mtm_regs_counter.sv
rtl/mtm_regs_watermark.sv
rtl/mtm_regs.sv
dv/unit/regs/tb_mtm_regs.sv
