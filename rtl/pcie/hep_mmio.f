rtl/pcie/hep_mmio_regs.sv
rtl/pcie/hep_mmio.sv
