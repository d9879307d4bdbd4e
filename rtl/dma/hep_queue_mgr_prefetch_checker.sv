// =============================================================================
// hep_queue_mgr_prefetch_checker.sv : buffer queue of the page prefetch
// =============================================================================

module hep_queue_mgr_prefetch_checker #(
  parameter int DEPTH   = 16,
  parameter int DEPTH_W = 4
) (
  input logic             clk,
  input logic             rst_n,
  input logic             clear_all,
  input logic [DEPTH_W:0] count_q,
  input logic [DEPTH_W:0] pushes,
  input logic             pop,
  input logic [      1:0] page_q,
  input logic [      1:0] head_last_page,
  input logic             prefetch_valid,
  input logic             prefetch_take
);

  // Line reads wait for room, so the queue never overflows
  assert_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_all |-> 32'(count_q) + 32'(pushes) <= DEPTH);

  assert_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);

  // The page counter stays within the head buffer's pages
  assert_page_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) count_q != '0 |-> page_q <= head_last_page);

  assert_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_take |-> prefetch_valid);

endmodule

bind hep_queue_mgr_prefetch hep_queue_mgr_prefetch_checker #(
  .DEPTH  (DEPTH),
  .DEPTH_W(DEPTH_W)
) u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .clear_all     (clear_all),
  .count_q       (count_q),
  .pushes        (pushes),
  .pop           (pop),
  .page_q        (page_q),
  .head_last_page(head.last_page),
  .prefetch_valid(prefetch_valid),
  .prefetch_take (prefetch_take)
);
