// =============================================================================
// hep_queue_mgr_func_reads_checker.sv : reads counted per function
// =============================================================================

module hep_queue_mgr_func_reads_checker
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  localparam int COUNT_W = $clog2(READ_SLOTS + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               clear_all,
  input logic               take_valid,
  input logic [ FUNC_W-1:0] take_func,
  input logic               done_valid,
  input logic [ FUNC_W-1:0] done_func,
  input logic [COUNT_W-1:0] take_reads,
  input logic [COUNT_W-1:0] done_reads
);

  // A returned read was counted, and no function passes its fast limit
  a_return_counted :
  assert property (@(posedge clk) disable iff (!rst_n || clear_all)
    done_valid && !(take_valid && take_func == done_func) |-> done_reads != '0);

  a_take_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n || clear_all)
    take_valid |-> take_reads < COUNT_W'(FUNC_READS_FAST));

endmodule

bind hep_queue_mgr_func_reads hep_queue_mgr_func_reads_checker u_func_reads_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .clear_all (clear_all),
  .take_valid(take_valid),
  .take_func (take_func),
  .done_valid(done_valid),
  .done_func (done_func),
  .take_reads(reads_q[take_func]),
  .done_reads(reads_q[done_func])
);
