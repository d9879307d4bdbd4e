# =============================================================================
# stats_exact_idle.sby : hep_stats snapshot exactness from an idle unit
# =============================================================================

[options]
mode bmc
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang hep_pkg.sv hep_ram_1r1w.sv hep_stats.sv hep_stats_props.sv hep_stats_formal.sv --top hep_stats_formal -G IDLE_START=1
chformal -remove hep_stats_formal/u_props.p_snapshot_fresh
prep -top hep_stats_formal

[files]
rtl/hep_pkg.sv
rtl/common/hep_ram_1r1w.sv
rtl/eth/hep_stats.sv
dv/formal/hep_stats_props.sv
dv/formal/hep_stats_formal.sv
