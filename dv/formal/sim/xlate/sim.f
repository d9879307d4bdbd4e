-f dv/unit/xlate/sim.f
dv/formal/hep_xlate_inval_props.sv
dv/formal/hep_xlate_inval_props_bind.sv
