# =============================================================================
# queue_mgr_order_bound.sby : hep_queue_mgr_wb writes within a bound
# =============================================================================

[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang hep_pkg.sv hep_queue_mgr_pkg.sv hep_ram_1r1w.sv hep_queue_mgr_pick.sv hep_rr_arbiter.sv hep_fifo.sv hep_queue_mgr_wb.sv hep_queue_mgr_order_props.sv hep_queue_mgr_order_formal.sv --top hep_queue_mgr_order_formal -G CHECK_REQUEST=0 -G CHECK_COMMIT=0 -G CHECK_FACTS=0 -G BOUND=16 -G EGRESS_WAIT=1 -G XLATE_WAIT=2 -G LOAD_GAP=8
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
