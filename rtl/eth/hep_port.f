rtl/eth/hep_port_pkg.sv
rtl/eth/hep_port_rx.sv
rtl/eth/hep_port_blocks.sv
rtl/eth/hep_port_deliver.sv
rtl/eth/hep_port_dispatch.sv
rtl/eth/hep_port_forward.sv
rtl/eth/hep_port_tx.sv
rtl/eth/hep_port_regs.sv
rtl/eth/hep_port.sv
