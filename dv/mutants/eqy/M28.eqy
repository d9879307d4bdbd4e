# M28 : equivalence of the translation pipeline with the loop bound mutant

[gold]
read_slang ../../../../rtl/hep_pkg.sv ../../../../rtl/xlate/hep_xlate_pkg.sv ../../../../rtl/common/hep_ram_sp.sv ../../../../rtl/common/hep_ram_sp_asap7.sv ../../../../rtl/common/hep_fifo.sv ../../../../rtl/common/hep_ram_1r1w.sv ../../../../rtl/common/hep_ram_1r1w_asap7.sv gold.sv --top hep_xlate_pipe
prep -top hep_xlate_pipe

[gate]
read_slang ../../../../rtl/hep_pkg.sv ../../../../rtl/xlate/hep_xlate_pkg.sv ../../../../rtl/common/hep_ram_sp.sv ../../../../rtl/common/hep_ram_sp_asap7.sv ../../../../rtl/common/hep_fifo.sv ../../../../rtl/common/hep_ram_1r1w.sv ../../../../rtl/common/hep_ram_1r1w_asap7.sv gate.sv --top hep_xlate_pipe
prep -top hep_xlate_pipe

[strategy sat]
use sat
