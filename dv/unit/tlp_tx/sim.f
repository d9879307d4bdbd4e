rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/pcie/hep_tlp_tx.f
-f rtl/pcie/hep_tlp_tx_sva.f
dv/unit/tlp_tx/tb_hep_tlp_tx.sv
