rtl/dma/hep_dma_tx_pkg.sv
rtl/dma/hep_dma_tx_stream.sv
rtl/dma/hep_dma_tx_out.sv
rtl/dma/hep_dma_tx_ctx.sv
rtl/dma/hep_dma_tx_read.sv
rtl/dma/hep_dma_tx_admit.sv
rtl/dma/hep_dma_tx.sv
