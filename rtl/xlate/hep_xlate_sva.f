rtl/xlate/hep_xlate_checker.sv
