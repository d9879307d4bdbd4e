# =============================================================================
# M28.eqy : translation pipeline against its loop-bound mutant
# =============================================================================
# The submodules are the same files on both sides, so they are black boxes.
# The pipeline's own logic is then proved equal for any value they return.

[gold]
read_slang @ROOT@/rtl/hep_pkg.sv @ROOT@/rtl/common/hep_ram_sp.sv @ROOT@/rtl/common/hep_ram_sp_asap7.sv @ROOT@/rtl/common/hep_fifo.sv @ROOT@/rtl/xlate/hep_xlate_pkg.sv @ROOT@/rtl/xlate/hep_xlate_tlb.sv @ROOT@/rtl/xlate/hep_xlate_gen.sv @ROOT@/rtl/xlate/hep_xlate_pins.sv @ROOT@/rtl/xlate/hep_xlate_victim.sv @ROOT@/rtl/xlate/hep_xlate_answer.sv @ROOT@/rtl/xlate/hep_xlate_intake.sv @ROOT@/rtl/xlate/hep_xlate_issue.sv gold.sv --top hep_xlate_pipe --blackboxed-module hep_fifo --blackboxed-module hep_xlate_tlb --blackboxed-module hep_xlate_gen --blackboxed-module hep_xlate_pins --blackboxed-module hep_xlate_victim --blackboxed-module hep_xlate_answer --blackboxed-module hep_xlate_intake --blackboxed-module hep_xlate_issue
prep -top hep_xlate_pipe

[gate]
read_slang @ROOT@/rtl/hep_pkg.sv @ROOT@/rtl/common/hep_ram_sp.sv @ROOT@/rtl/common/hep_ram_sp_asap7.sv @ROOT@/rtl/common/hep_fifo.sv @ROOT@/rtl/xlate/hep_xlate_pkg.sv @ROOT@/rtl/xlate/hep_xlate_tlb.sv @ROOT@/rtl/xlate/hep_xlate_gen.sv @ROOT@/rtl/xlate/hep_xlate_pins.sv @ROOT@/rtl/xlate/hep_xlate_victim.sv @ROOT@/rtl/xlate/hep_xlate_answer.sv @ROOT@/rtl/xlate/hep_xlate_intake.sv @ROOT@/rtl/xlate/hep_xlate_issue.sv gate.sv --top hep_xlate_pipe --blackboxed-module hep_fifo --blackboxed-module hep_xlate_tlb --blackboxed-module hep_xlate_gen --blackboxed-module hep_xlate_pins --blackboxed-module hep_xlate_victim --blackboxed-module hep_xlate_answer --blackboxed-module hep_xlate_intake --blackboxed-module hep_xlate_issue
prep -top hep_xlate_pipe

[strategy sat]
use sat
depth 5
