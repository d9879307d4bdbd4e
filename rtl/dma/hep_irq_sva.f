rtl/dma/hep_irq_checker.sv
rtl/dma/hep_irq_moderation_checker.sv
