rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/dma/hep_irq.f
-f rtl/dma/hep_irq_sva.f
dv/unit/irq/tb_hep_irq.sv
