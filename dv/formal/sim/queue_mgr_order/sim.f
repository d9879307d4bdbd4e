-f dv/unit/queue_mgr/sim.f
dv/formal/hep_queue_mgr_order_props.sv
dv/formal/hep_queue_mgr_order_props_bind.sv
