# =============================================================================
# stats_idle.sby : hep_stats from an idle state with any counter values
# =============================================================================

[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang hep_pkg.sv hep_ram_1r1w.sv hep_stats.sv hep_stats_props.sv hep_stats_formal.sv --top hep_stats_formal -G IDLE_START=1 -G NUM_ROWS=2 -G COUNT_W=8
prep -top hep_stats_formal

[files]
rtl/hep_pkg.sv
rtl/common/hep_ram_1r1w.sv
rtl/eth/hep_stats.sv
dv/formal/hep_stats_props.sv
dv/formal/hep_stats_formal.sv
