# =============================================================================
# acl_commit.sby : hep_acl lookups against commits, 16 rules
# =============================================================================

[options]
mode bmc
depth 9

[engines]
smtbmc yices

[script]
read_slang hep_pkg.sv hep_acl.sv hep_acl_props.sv hep_acl_formal.sv --top hep_acl_formal -G NUM_RULES=16
prep -top hep_acl_formal

[files]
rtl/hep_pkg.sv
rtl/eth/hep_acl.sv
dv/formal/hep_acl_props.sv
dv/formal/hep_acl_formal.sv
