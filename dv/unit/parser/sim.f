rtl/hep_pkg.sv
-f rtl/eth/hep_parser.f
-f rtl/eth/hep_parser_sva.f
dv/unit/parser/tb_hep_parser.sv
