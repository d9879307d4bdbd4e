rtl/eth/hep_stats.sv
