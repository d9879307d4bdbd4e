rtl/dma/hep_irq_pkg.sv
rtl/dma/hep_irq_moderation.sv
rtl/dma/hep_irq.sv
