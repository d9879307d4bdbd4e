rtl/xlate/hep_xlate_pkg.sv
rtl/xlate/hep_xlate_regs.sv
rtl/xlate/hep_xlate_inval.sv
rtl/xlate/hep_xlate_tlb.sv
rtl/xlate/hep_xlate_victim.sv
rtl/xlate/hep_xlate_gen.sv
rtl/xlate/hep_xlate_pins.sv
rtl/xlate/hep_xlate_answer.sv
rtl/xlate/hep_xlate_intake.sv
rtl/xlate/hep_xlate_issue.sv
rtl/xlate/hep_xlate_pipe.sv
rtl/xlate/hep_xlate_prefetch.sv
rtl/xlate/hep_xlate_waiters.sv
rtl/xlate/hep_xlate_walk_cache.sv
rtl/xlate/hep_xlate_walk_start.sv
rtl/xlate/hep_xlate_walk.sv
rtl/xlate/hep_xlate.sv
