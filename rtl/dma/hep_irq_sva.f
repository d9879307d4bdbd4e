rtl/dma/hep_irq_checker.sv
