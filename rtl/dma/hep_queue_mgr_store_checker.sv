// =============================================================================
// hep_queue_mgr_store_checker.sv : descriptor store reads against its writes
// =============================================================================

module hep_queue_mgr_store_checker
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   desc_read,
  input logic [    CHUNK_W-1:0] desc_read_chunk,
  input op_kind_e               read_kind,
  input logic [            2:0] read_slot,
  input logic [ DESC_BATCH-1:0] span3,
  input logic [ DESC_BATCH-1:0] store_write_q,
  input logic [    CHUNK_W-1:0] store_chunk_q [DESC_BATCH]
);

  // Lanes that stage 4 takes from the read
  logic [DESC_BATCH-1:0] read_lanes;

  assign read_lanes = read_kind == OP_WBCHECK ? span3 : DESC_BATCH'(1) << read_slot;

  // Lanes written in the cycle of the read, which the read misses
  logic [DESC_BATCH-1:0] written_lanes;

  always_comb begin
    for (int lane = 0; lane < DESC_BATCH; lane++) begin
      written_lanes[lane] = store_write_q[lane] && store_chunk_q[lane] == desc_read_chunk;
    end
  end

  // A descriptor is never read while its store write is landing
  assert_store_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_read |-> (read_lanes & written_lanes) == '0);

endmodule

bind hep_queue_mgr_data hep_queue_mgr_store_checker u_store_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .desc_read      (desc_read),
  .desc_read_chunk(desc_read_chunk),
  .read_kind      (stage3_q.kind),
  .read_slot      (stage3_q.index[2:0]),
  .span3          (span3),
  .store_write_q  (store_write_q),
  .store_chunk_q  (store_chunk_q)
);
