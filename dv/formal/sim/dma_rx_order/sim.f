-f dv/unit/dma_rx/sim.f
dv/formal/hep_dma_rx_order_props.sv
dv/formal/hep_dma_rx_order_props_bind.sv
