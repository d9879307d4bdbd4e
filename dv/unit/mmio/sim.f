rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/pcie/hep_mmio.f
-f rtl/pcie/hep_mmio_sva.f
dv/unit/mmio/tb_mmio.sv
