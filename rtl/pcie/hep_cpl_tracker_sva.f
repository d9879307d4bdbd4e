rtl/pcie/hep_cpl_tracker_checker.sv
