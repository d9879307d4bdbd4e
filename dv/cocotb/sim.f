-f rtl/hep.f
dv/cocotb/tb_hep_cocotb.sv
-f rtl/hep_sva.f
