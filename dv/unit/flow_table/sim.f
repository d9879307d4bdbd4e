+incdir+dv/unit/flow_table
rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/eth/hep_flow_table.f
-f rtl/eth/hep_flow_table_sva.f
dv/unit/flow_table/tb_flow_table.sv
