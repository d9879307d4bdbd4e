rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/dma/hep_dma_tx.f
-f rtl/dma/hep_dma_tx_sva.f
dv/unit/dma_tx/tb_dma_tx.sv
dv/unit/dma_tx/tb_dma_tx_probe.sv
