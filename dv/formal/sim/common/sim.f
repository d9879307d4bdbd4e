-f dv/unit/common/sim.f
dv/formal/hep_fifo_props.sv
dv/formal/hep_fifo_props_bind.sv
