-f dv/unit/queue_mgr/sim.f
dv/formal/hep_queue_mgr_event_props.sv
dv/formal/hep_queue_mgr_event_props_bind.sv
