# =============================================================================
# fifo_flop.sby : hep_fifo flop storage, depth 3
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang hep_fifo.sv hep_fifo_props.sv hep_fifo_formal.sv --top hep_fifo_formal -G DEPTH=3 -G USE_RAM=0
prep -top hep_fifo_formal

[files]
rtl/common/hep_fifo.sv
dv/formal/hep_fifo_props.sv
dv/formal/hep_fifo_formal.sv
