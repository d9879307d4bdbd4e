# =============================================================================
# dma_rx_order_bmc.sby : hep_dma_rx reports a frame after its writes, bounded
# =============================================================================

[options]
mode bmc
depth 22

[engines]
abc bmc3

[script]
read_slang hep_pkg.sv hep_ram_1r1w.sv hep_fifo.sv hep_rr_arbiter.sv hep_func_hold.sv hep_dma_rx_pkg.sv hep_dma_rx_read.sv hep_dma_rx_ctx.sv hep_dma_rx_intake.sv hep_dma_rx_issue.sv hep_dma_rx_finish.sv hep_dma_rx_wait.sv hep_dma_rx.sv hep_dma_rx_order_props.sv hep_dma_rx_order_formal.sv --top hep_dma_rx_order_formal
prep -top hep_dma_rx_order_formal

[files]
rtl/hep_pkg.sv
rtl/common/hep_ram_1r1w.sv
rtl/common/hep_fifo.sv
rtl/common/hep_rr_arbiter.sv
rtl/common/hep_func_hold.sv
rtl/dma/hep_dma_rx_pkg.sv
rtl/dma/hep_dma_rx_read.sv
rtl/dma/hep_dma_rx_ctx.sv
rtl/dma/hep_dma_rx_intake.sv
rtl/dma/hep_dma_rx_issue.sv
rtl/dma/hep_dma_rx_finish.sv
rtl/dma/hep_dma_rx_wait.sv
rtl/dma/hep_dma_rx.sv
dv/formal/hep_dma_rx_order_props.sv
dv/formal/hep_dma_rx_order_formal.sv
