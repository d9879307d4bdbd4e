-f dv/unit/irq/sim.f
dv/formal/hep_irq_order_props.sv
dv/formal/hep_irq_order_props_bind.sv
