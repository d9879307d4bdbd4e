-f dv/unit/cpl_tracker/sim.f
dv/formal/hep_cpl_tracker_props.sv
dv/formal/hep_cpl_tracker_props_bind.sv
