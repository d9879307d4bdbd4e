# =============================================================================
# queue_mgr_order.sby : hep_queue_mgr_wb writes and commits in order
# =============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang hep_pkg.sv hep_queue_mgr_pkg.sv hep_ram_1r1w.sv hep_queue_mgr_pick.sv hep_rr_arbiter.sv hep_fifo.sv hep_queue_mgr_wb.sv hep_queue_mgr_order_props.sv hep_queue_mgr_order_formal.sv --top hep_queue_mgr_order_formal -G CHECK_BOUND=0
prep -top hep_queue_mgr_order_formal

[files]
rtl/hep_pkg.sv
rtl/dma/hep_queue_mgr_pkg.sv
rtl/common/hep_ram_1r1w.sv
rtl/dma/hep_queue_mgr_pick.sv
rtl/common/hep_rr_arbiter.sv
rtl/common/hep_fifo.sv
rtl/dma/hep_queue_mgr_wb.sv
dv/formal/hep_queue_mgr_order_props.sv
dv/formal/hep_queue_mgr_order_formal.sv
