rtl/pcie/hep_tlp_tx_framer.sv
rtl/pcie/hep_tlp_tx.sv
