-f dv/unit/acl/sim.f
dv/formal/hep_acl_props.sv
dv/formal/hep_acl_props_bind.sv
