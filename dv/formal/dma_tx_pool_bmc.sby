# =============================================================================
# dma_tx_pool_bmc.sby : frame-buffer chunk pool to 16 cycles
# =============================================================================

[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang hep_dma_tx_chunk_pool.sv hep_dma_tx_pool_props.sv hep_dma_tx_pool_formal.sv --top hep_dma_tx_pool_formal -G CHUNKS=8
prep -top hep_dma_tx_pool_formal

[files]
rtl/dma/hep_dma_tx_chunk_pool.sv
dv/formal/hep_dma_tx_pool_props.sv
dv/formal/hep_dma_tx_pool_formal.sv
