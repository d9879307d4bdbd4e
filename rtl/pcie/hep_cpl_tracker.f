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
