rtl/hep_pkg.sv
rtl/dma/hep_irq_pkg.sv
rtl/common/hep_reset_sync.sv
dv/unit/regs/tb_hep_regs.sv
dv/unit/regs/regs_dpi.c
