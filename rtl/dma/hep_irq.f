rtl/dma/hep_irq.sv
