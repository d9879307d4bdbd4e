rtl/dma/hep_irq_pkg.sv
rtl/dma/hep_irq_moderation.sv
rtl/dma/hep_irq_fault.sv
rtl/dma/hep_irq.sv
