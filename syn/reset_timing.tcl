# =============================================================================
# reset_timing.tcl
# Times a unit's reset once the layout has buffered it
# =============================================================================

# The input delays of constraints.sdc already hold on rst_n, so removing the
# false path is enough to check recovery and removal from it.
unset_path_exceptions -from [get_ports rst_n]
