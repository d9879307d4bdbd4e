rtl/dma/hep_queue_mgr_checker.sv
