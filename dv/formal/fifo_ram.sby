# =============================================================================
# fifo_ram.sby : hep_fifo RAM storage, depth 5
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang hep_fifo.sv hep_ram_1r1w.sv hep_fifo_props.sv hep_fifo_formal.sv --top hep_fifo_formal -G DEPTH=5 -G USE_RAM=1
prep -top hep_fifo_formal

[files]
rtl/common/hep_fifo.sv
rtl/common/hep_ram_1r1w.sv
dv/formal/hep_fifo_props.sv
dv/formal/hep_fifo_formal.sv
