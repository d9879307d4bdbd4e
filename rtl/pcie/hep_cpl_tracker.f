rtl/pcie/hep_cpl_tracker_align.sv
rtl/pcie/hep_cpl_tracker.sv
