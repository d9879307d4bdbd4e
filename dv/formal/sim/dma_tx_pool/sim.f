-f dv/unit/dma_tx/sim.f
dv/formal/hep_dma_tx_pool_props.sv
dv/formal/hep_dma_tx_pool_props_bind.sv
