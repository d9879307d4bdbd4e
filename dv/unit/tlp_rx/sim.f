rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/pcie/hep_tlp_rx.f
-f rtl/pcie/hep_tlp_rx_sva.f
dv/unit/tlp_rx/tb_hep_tlp_rx.sv
