rtl/dma/hep_dma_tx_checker.sv
rtl/dma/hep_dma_tx_port_checker.sv
