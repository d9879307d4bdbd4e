# =============================================================================
# M38.eqy : TX DMA top against its padding-width mutant
# =============================================================================
# The submodules are the same files on both sides, so they are black boxes.
# The mutant's wider zero padding is cut back to the vector's width on
# assignment, so only the top's own logic is compared.

[gold]
read_slang @ROOT@/rtl/hep_pkg.sv @ROOT@/rtl/common/hep_ram_sp.sv @ROOT@/rtl/common/hep_ram_sp_asap7.sv @ROOT@/rtl/common/hep_ram_1r1w.sv @ROOT@/rtl/common/hep_ram_1r1w_asap7.sv @ROOT@/rtl/common/hep_fifo.sv @ROOT@/rtl/common/hep_rr_arbiter.sv @ROOT@/rtl/common/hep_func_hold.sv @ROOT@/rtl/dma/hep_dma_tx_pkg.sv @ROOT@/rtl/dma/hep_dma_tx_arbiter.sv @ROOT@/rtl/dma/hep_dma_tx_chunk_pool.sv @ROOT@/rtl/dma/hep_dma_tx_fbuf.sv @ROOT@/rtl/dma/hep_dma_tx_frames.sv @ROOT@/rtl/dma/hep_dma_tx_send.sv @ROOT@/rtl/dma/hep_dma_tx_port.sv @ROOT@/rtl/dma/hep_dma_tx_move.sv @ROOT@/rtl/dma/hep_dma_tx_ctx.sv @ROOT@/rtl/dma/hep_dma_tx_read.sv @ROOT@/rtl/dma/hep_dma_tx_queue.sv @ROOT@/rtl/dma/hep_dma_tx_drop.sv @ROOT@/rtl/dma/hep_dma_tx_admit.sv gold.sv --top hep_dma_tx --blackboxed-module hep_dma_tx_admit --blackboxed-module hep_dma_tx_ctx --blackboxed-module hep_dma_tx_read --blackboxed-module hep_dma_tx_move --blackboxed-module hep_dma_tx_port --blackboxed-module hep_fifo --blackboxed-module hep_func_hold --blackboxed-module hep_dma_tx_arbiter
prep -top hep_dma_tx

[gate]
read_slang @ROOT@/rtl/hep_pkg.sv @ROOT@/rtl/common/hep_ram_sp.sv @ROOT@/rtl/common/hep_ram_sp_asap7.sv @ROOT@/rtl/common/hep_ram_1r1w.sv @ROOT@/rtl/common/hep_ram_1r1w_asap7.sv @ROOT@/rtl/common/hep_fifo.sv @ROOT@/rtl/common/hep_rr_arbiter.sv @ROOT@/rtl/common/hep_func_hold.sv @ROOT@/rtl/dma/hep_dma_tx_pkg.sv @ROOT@/rtl/dma/hep_dma_tx_arbiter.sv @ROOT@/rtl/dma/hep_dma_tx_chunk_pool.sv @ROOT@/rtl/dma/hep_dma_tx_fbuf.sv @ROOT@/rtl/dma/hep_dma_tx_frames.sv @ROOT@/rtl/dma/hep_dma_tx_send.sv @ROOT@/rtl/dma/hep_dma_tx_port.sv @ROOT@/rtl/dma/hep_dma_tx_move.sv @ROOT@/rtl/dma/hep_dma_tx_ctx.sv @ROOT@/rtl/dma/hep_dma_tx_read.sv @ROOT@/rtl/dma/hep_dma_tx_queue.sv @ROOT@/rtl/dma/hep_dma_tx_drop.sv @ROOT@/rtl/dma/hep_dma_tx_admit.sv gate.sv --top hep_dma_tx --blackboxed-module hep_dma_tx_admit --blackboxed-module hep_dma_tx_ctx --blackboxed-module hep_dma_tx_read --blackboxed-module hep_dma_tx_move --blackboxed-module hep_dma_tx_port --blackboxed-module hep_fifo --blackboxed-module hep_func_hold --blackboxed-module hep_dma_tx_arbiter
prep -top hep_dma_tx

[strategy sat]
use sat
depth 5
