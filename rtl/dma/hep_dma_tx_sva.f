rtl/dma/hep_dma_tx_checker.sv
rtl/dma/hep_dma_tx_stream_checker.sv
