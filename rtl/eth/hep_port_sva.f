rtl/eth/hep_port_checker.sv
