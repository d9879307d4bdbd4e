rtl/pcie/hep_tlp_tx_framer_checker.sv
rtl/pcie/hep_tlp_tx_checker.sv
