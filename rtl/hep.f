rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/pcie/hep_tlp_rx.f
-f rtl/pcie/hep_tlp_tx.f
-f rtl/pcie/hep_cpl_tracker.f
-f rtl/pcie/hep_cfg_space.f
-f rtl/pcie/hep_mmio.f
-f rtl/dma/hep_queue_mgr.f
-f rtl/dma/hep_dma_rx.f
-f rtl/dma/hep_dma_tx.f
-f rtl/dma/hep_irq.f
-f rtl/xlate/hep_xlate.f
-f rtl/eth/hep_parser.f
-f rtl/eth/hep_classify.f
-f rtl/eth/hep_flow_table.f
-f rtl/eth/hep_acl.f
-f rtl/eth/hep_stats.f
-f rtl/eth/hep_port.f
rtl/hep_top.sv
