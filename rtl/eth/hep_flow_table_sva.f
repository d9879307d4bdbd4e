rtl/eth/hep_flow_table_checker.sv
