// =============================================================================
// hep_xlate_inval_props_bind.sv : simulation bind of the record bound
// =============================================================================

bind hep_xlate_inval hep_xlate_inval_props #(
  .BOUND    (511),
  .PIN_SLOTS(PIN_SLOTS),
  .WATCH_ALL(1'b1)
) u_props (
  .clk         (clk),
  .rst_n       (rst_n),
  .pf_reset    (pf_reset),
  .pf_quiesce  (cfg_func_ctrl.quiesce_req[hep_pkg::PF_FUNC]),
  .pf_master   (cfg_func_ctrl.bus_master[hep_pkg::PF_FUNC]),
  .slot_state  ({<<2{state_q}}),
  .slot_snap   ({<<PIN_SLOTS{snap_q}}),
  .record_busy (inval_busy),
  .record_id   (record_id_q),
  .watch_slot_i('0)
);
