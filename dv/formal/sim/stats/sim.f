-f dv/unit/stats/sim.f
dv/formal/hep_stats_props.sv
dv/formal/hep_stats_props_bind.sv
