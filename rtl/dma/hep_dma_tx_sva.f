rtl/dma/hep_dma_tx_checker.sv
