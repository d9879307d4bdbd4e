rtl/common/hep_ram_sp_checker.sv
rtl/common/hep_ram_1r1w_checker.sv
rtl/common/hep_fifo_checker.sv
