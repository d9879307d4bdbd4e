rtl/pcie/hep_cfg_space_seq.sv
rtl/pcie/hep_cfg_space_aer.sv
rtl/pcie/hep_cfg_space_egress.sv
rtl/pcie/hep_cfg_space.sv
