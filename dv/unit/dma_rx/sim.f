rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/dma/hep_dma_rx.f
-f rtl/dma/hep_dma_rx_sva.f
dv/unit/dma_rx/tb_dma_rx.sv
