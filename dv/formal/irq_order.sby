# =============================================================================
# irq_order.sby : hep_irq sends a message after an event
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang hep_pkg.sv hep_ram_sp.sv hep_fifo.sv hep_irq_pkg.sv hep_irq_moderation.sv hep_irq_fault.sv hep_irq.sv hep_irq_order_props.sv hep_irq_order_formal.sv --top hep_irq_order_formal
prep -top hep_irq_order_formal
# Table and setting RAMs cut, so every read returns any value
cutpoint w:dut.ram_read_data w:dut.u_moderation.ram_read_data

[files]
rtl/hep_pkg.sv
rtl/common/hep_ram_sp.sv
rtl/common/hep_fifo.sv
rtl/dma/hep_irq_pkg.sv
rtl/dma/hep_irq_moderation.sv
rtl/dma/hep_irq_fault.sv
rtl/dma/hep_irq.sv
dv/formal/hep_irq_order_props.sv
dv/formal/hep_irq_order_formal.sv
