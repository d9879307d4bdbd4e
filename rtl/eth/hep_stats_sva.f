rtl/eth/hep_stats_checker.sv
