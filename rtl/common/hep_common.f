rtl/common/hep_reset_sync.sv
rtl/common/hep_ram_sp.sv
rtl/common/hep_ram_sp_asap7.sv
rtl/common/hep_ram_1r1w.sv
rtl/common/hep_ram_1r1w_asap7.sv
rtl/common/hep_fifo.sv
rtl/common/hep_rr_arbiter.sv
rtl/common/hep_func_hold.sv
