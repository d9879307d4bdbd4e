# =============================================================================
# inval_record_release.sby : hep_xlate_inval records only after pin release
# =============================================================================

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang hep_pkg.sv hep_xlate_pkg.sv hep_rr_arbiter.sv hep_xlate_inval.sv hep_xlate_inval_props.sv hep_xlate_inval_formal.sv --top hep_xlate_inval_formal -G CHECK_BOUND=0 -G PINS=2 -G CMD_GAP=1 -G EGRESS_WAIT=15
prep -top hep_xlate_inval_formal

[files]
rtl/hep_pkg.sv
rtl/xlate/hep_xlate_pkg.sv
rtl/common/hep_rr_arbiter.sv
rtl/xlate/hep_xlate_inval.sv
dv/formal/hep_xlate_inval_props.sv
dv/formal/hep_xlate_inval_formal.sv
