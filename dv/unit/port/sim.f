rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/eth/hep_port.f
-f rtl/eth/hep_port_sva.f
dv/unit/port/tb_hep_port.sv
