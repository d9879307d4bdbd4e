rtl/eth/hep_parser.sv
