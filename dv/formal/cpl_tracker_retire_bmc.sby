# =============================================================================
# cpl_tracker_retire_bmc.sby : hep_cpl_tracker retirement after the last completion, bounded
# =============================================================================

[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang hep_pkg.sv hep_fifo.sv hep_ram_1r1w.sv hep_cpl_tracker_pkg.sv hep_cpl_tracker_align.sv hep_cpl_tracker_alloc.sv hep_cpl_tracker_intake.sv hep_cpl_tracker_buffer.sv hep_cpl_tracker_sweep.sv hep_cpl_tracker_outstanding.sv hep_cpl_tracker_regs.sv hep_cpl_tracker_report.sv hep_cpl_tracker.sv hep_cpl_tracker_props.sv hep_cpl_tracker_formal.sv --top hep_cpl_tracker_formal -G CHECK=8 -G ASSUME=7 -G TIMER_W=1 -G MAX_LINES=1
prep -top hep_cpl_tracker_formal
setundef -anyseq

[files]
rtl/hep_pkg.sv
rtl/common/hep_fifo.sv
rtl/common/hep_ram_1r1w.sv
rtl/pcie/hep_cpl_tracker_pkg.sv
rtl/pcie/hep_cpl_tracker_align.sv
rtl/pcie/hep_cpl_tracker_alloc.sv
rtl/pcie/hep_cpl_tracker_intake.sv
rtl/pcie/hep_cpl_tracker_buffer.sv
rtl/pcie/hep_cpl_tracker_sweep.sv
rtl/pcie/hep_cpl_tracker_outstanding.sv
rtl/pcie/hep_cpl_tracker_regs.sv
rtl/pcie/hep_cpl_tracker_report.sv
rtl/pcie/hep_cpl_tracker.sv
dv/formal/hep_cpl_tracker_props.sv
dv/formal/hep_cpl_tracker_formal.sv
