// =============================================================================
// hep_fifo_props_bind.sv : simulation bind of the FIFO properties
// =============================================================================

bind hep_fifo hep_fifo_props #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_props (
  .clk         (clk),
  .rst_n       (rst_n),
  .clear_i     (clear_i),
  .push_valid_i(push_valid_i),
  .push_ready_o(push_ready_o),
  .push_data_i (push_data_i),
  .pop_valid_o (pop_valid_o),
  .pop_ready_i (pop_ready_i),
  .pop_data_o  (pop_data_o),
  .count_o     (count_o),
  .track_i     (1'b1)
);
