rtl/dma/hep_dma_tx_pkg.sv
rtl/dma/hep_dma_tx_arbiter.sv
rtl/dma/hep_dma_tx_chunk_pool.sv
rtl/dma/hep_dma_tx_fbuf.sv
rtl/dma/hep_dma_tx_frames.sv
rtl/dma/hep_dma_tx_drop.sv
rtl/dma/hep_dma_tx_send.sv
rtl/dma/hep_dma_tx_port.sv
rtl/dma/hep_dma_tx_move.sv
rtl/dma/hep_dma_tx_ctx.sv
rtl/dma/hep_dma_tx_read.sv
rtl/dma/hep_dma_tx_queue.sv
rtl/dma/hep_dma_tx_admit.sv
rtl/dma/hep_dma_tx.sv
