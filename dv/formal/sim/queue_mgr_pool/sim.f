-f dv/unit/queue_mgr/sim.f
dv/formal/hep_queue_mgr_pool_props.sv
dv/formal/hep_queue_mgr_pool_props_bind.sv
