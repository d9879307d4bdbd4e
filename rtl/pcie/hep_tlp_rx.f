rtl/pcie/hep_tlp_rx_cpl.sv
rtl/pcie/hep_tlp_rx.sv
