rtl/dma/hep_queue_mgr_checker.sv
rtl/dma/hep_queue_mgr_prefetch_checker.sv
rtl/dma/hep_queue_mgr_ring_checker.sv
rtl/dma/hep_queue_mgr_fetch_checker.sv
rtl/dma/hep_queue_mgr_func_limit_checker.sv
rtl/dma/hep_queue_mgr_queue_checker.sv
rtl/dma/hep_queue_mgr_count_checker.sv
rtl/dma/hep_queue_mgr_onehot_checker.sv
rtl/dma/hep_queue_mgr_store_checker.sv
rtl/dma/hep_queue_mgr_wb_checker.sv
