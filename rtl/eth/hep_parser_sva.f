rtl/eth/hep_parser_checker.sv
