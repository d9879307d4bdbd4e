rtl/pcie/hep_cfg_space_checker.sv
