rtl/dma/hep_dma_rx_pkg.sv
rtl/dma/hep_dma_rx_read.sv
rtl/dma/hep_dma_rx_ctx.sv
rtl/dma/hep_dma_rx_intake.sv
rtl/dma/hep_dma_rx_issue.sv
rtl/dma/hep_dma_rx_finish.sv
rtl/dma/hep_dma_rx_wait.sv
rtl/dma/hep_dma_rx.sv
