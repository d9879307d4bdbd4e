rtl/eth/hep_classify_checker.sv
