-f rtl/common/hep_common_sva.f
-f rtl/pcie/hep_tlp_rx_sva.f
-f rtl/pcie/hep_tlp_tx_sva.f
-f rtl/pcie/hep_cpl_tracker_sva.f
-f rtl/pcie/hep_cfg_space_sva.f
-f rtl/pcie/hep_mmio_sva.f
-f rtl/dma/hep_queue_mgr_sva.f
-f rtl/dma/hep_dma_rx_sva.f
-f rtl/dma/hep_dma_tx_sva.f
-f rtl/dma/hep_irq_sva.f
-f rtl/xlate/hep_xlate_sva.f
-f rtl/eth/hep_parser_sva.f
-f rtl/eth/hep_classify_sva.f
-f rtl/eth/hep_flow_table_sva.f
-f rtl/eth/hep_acl_sva.f
-f rtl/eth/hep_stats_sva.f
-f rtl/eth/hep_port_sva.f
