rtl/dma/hep_dma_rx_checker.sv
