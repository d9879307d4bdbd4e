rtl/xlate/hep_xlate_pkg.sv
rtl/xlate/hep_xlate_regs.sv
rtl/xlate/hep_xlate_inval.sv
rtl/xlate/hep_xlate_pipe.sv
rtl/xlate/hep_xlate_walk.sv
rtl/xlate/hep_xlate.sv
