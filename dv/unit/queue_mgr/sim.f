rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/dma/hep_queue_mgr.f
-f rtl/dma/hep_queue_mgr_sva.f
dv/unit/queue_mgr/tb_queue_mgr.sv
