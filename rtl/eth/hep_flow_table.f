rtl/eth/hep_flow_table_pkg.sv
rtl/eth/hep_flow_table_hash.sv
rtl/eth/hep_flow_table_store.sv
rtl/eth/hep_flow_table_gen.sv
rtl/eth/hep_flow_table_engine.sv
rtl/eth/hep_flow_table_regs.sv
rtl/eth/hep_flow_table.sv
