-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
dv/unit/common/tb_hep_fifo.sv
dv/unit/common/tb_hep_ram_sp.sv
dv/unit/common/tb_hep_ram_1r1w.sv
dv/unit/common/tb_hep_reset_sync.sv
