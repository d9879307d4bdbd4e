rtl/eth/hep_classify_map.sv
rtl/eth/hep_classify.sv
