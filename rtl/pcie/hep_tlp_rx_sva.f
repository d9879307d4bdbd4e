rtl/pcie/hep_tlp_rx_cpl_checker.sv
rtl/pcie/hep_tlp_rx_checker.sv
