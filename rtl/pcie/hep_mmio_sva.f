rtl/pcie/hep_mmio_checker.sv
