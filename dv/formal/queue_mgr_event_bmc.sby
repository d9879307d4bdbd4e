# =============================================================================
# queue_mgr_event_bmc.sby : hep_queue_mgr_ring events, bounded, without facts
# =============================================================================

[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang hep_pkg.sv hep_queue_mgr_pkg.sv hep_queue_mgr_pick.sv hep_queue_mgr_select.sv hep_queue_mgr_stage.sv hep_queue_mgr_ring_scan.sv hep_queue_mgr_ring_read.sv hep_queue_mgr_ring_next.sv hep_queue_mgr_ring_ready.sv hep_queue_mgr_ring.sv hep_queue_mgr_event_props.sv hep_queue_mgr_event_formal.sv --top hep_queue_mgr_event_formal -G PAIRS=2 -G POOL_CHUNKS=8 -G SHARED=4 -G SIZE_LOG_MAX=5 -G CHECK_FACTS=0
prep -top hep_queue_mgr_event_formal
# Ring pickers and timer scan cut, so any operation reaches any ring in any cycle
cutpoint w:dut.u_select.*_pick_valid w:dut.u_select.fetch_index w:dut.u_select.push_index w:dut.u_select.wb_index w:dut.u_select.idle_index w:dut.u_select.drain_index w:dut.u_scan.scan_idle w:dut.u_scan.scan_expire

[files]
rtl/hep_pkg.sv
rtl/dma/hep_queue_mgr_pkg.sv
rtl/dma/hep_queue_mgr_pick.sv
rtl/dma/hep_queue_mgr_select.sv
rtl/dma/hep_queue_mgr_stage.sv
rtl/dma/hep_queue_mgr_ring_scan.sv
rtl/dma/hep_queue_mgr_ring_read.sv
rtl/dma/hep_queue_mgr_ring_next.sv
rtl/dma/hep_queue_mgr_ring_ready.sv
rtl/dma/hep_queue_mgr_ring.sv
dv/formal/hep_queue_mgr_event_props.sv
dv/formal/hep_queue_mgr_event_formal.sv
