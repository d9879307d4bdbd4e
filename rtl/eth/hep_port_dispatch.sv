// =============================================================================
// hep_port_dispatch.sv : verdict matching, outcome and buffer share
// =============================================================================

module hep_port_dispatch
  import hep_pkg::*;
  import hep_port_pkg::*;
#(
  parameter int BLOCKS = PKT_BLOCKS,
  parameter int FUNCS  = NUM_FUNC
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            rx_record_valid,
  input  frame_record_t                   rx_record,
  output logic                            record_ready,
  input  logic                            cls_port_verdict_valid,
  input  verdict_t                        cls_port_verdict,
  input  logic          [ PB_COUNT_W-1:0] pb_cap                [FUNCS],
  output logic                            port_dmarx_frame_valid,
  output rx_frame_t                       port_dmarx_frame,
  input  logic                            dmarx_port_frame_ready,
  input  logic          [   NUM_FUNC-1:0] dmarx_port_func_ready,
  output logic                            forward_job_valid,
  output forward_job_t                    forward_job,
  input  logic                            forward_job_ready,
  output logic                            drop_release_valid,
  output logic          [PKT_BLOCK_W-1:0] drop_release_block,
  input  logic                            drop_release_ready,
  output logic                            dispatch_count_valid,
  output count_event_t                    dispatch_count,
  input  logic                            dispatch_count_ready,
  input  logic                            uncharge_valid,
  // Block numbers stay below BLOCKS, so a smaller buffer leaves high bits unread
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic          [PKT_BLOCK_W-1:0] uncharge_first_block
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int RECORDS = BLOCKS;
  localparam int RECORD_COUNT_W = $clog2(RECORDS + 1);
  localparam int SLOT_W = $clog2(BLOCKS);

  // ===========================================================================
  // Frame records and verdicts
  // ===========================================================================

  // Both queues hold one entry per frame given to the parser. A frame starts
  // only while the record queue has room, and each verdict belongs to a frame
  // that has a record or is arriving, so neither queue overflows.
  logic                               record_valid;
  frame_record_t                      record;
  logic                               record_pop;
  logic          [RECORD_COUNT_W-1:0] record_count;
  logic                               record_push_ready;
  logic                               verdict_valid;
  verdict_t                           verdict;
  logic                               verdict_push_ready;
  logic          [RECORD_COUNT_W-1:0] verdict_count;

  hep_fifo #(
    .WIDTH  ($bits(frame_record_t)),
    .DEPTH  (RECORDS),
    .USE_RAM(1'b1)
  ) u_record_queue (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(rx_record_valid),
    .push_ready_o(record_push_ready),
    .push_data_i (rx_record),
    .pop_valid_o (record_valid),
    .pop_ready_i (record_pop),
    .pop_data_o  (record),
    .count_o     (record_count)
  );

  hep_fifo #(
    .WIDTH  ($bits(verdict_t)),
    .DEPTH  (RECORDS),
    .USE_RAM(1'b1)
  ) u_verdict_queue (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(cls_port_verdict_valid),
    .push_ready_o(verdict_push_ready),
    .push_data_i (cls_port_verdict),
    .pop_valid_o (verdict_valid),
    .pop_ready_i (record_pop),
    .pop_data_o  (verdict),
    .count_o     (verdict_count)
  );

  assign record_ready = (record_count < RECORD_COUNT_W'(RECORDS));

  // ===========================================================================
  // Head stage
  // ===========================================================================

  logic          head_valid_q;
  frame_record_t head_record_q;
  verdict_t      head_verdict_q;
  logic          head_done;

  assign record_pop = record_valid && verdict_valid && (!head_valid_q || head_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (!head_valid_q || head_done) begin
      head_valid_q <= record_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (record_pop) begin
      head_record_q  <= record;
      head_verdict_q <= verdict;
    end
  end

  // ===========================================================================
  // Outcome
  // ===========================================================================

  typedef enum logic [1:0] {
    OUT_DROP    = 2'd0,
    OUT_FORWARD = 2'd1,
    OUT_DELIVER = 2'd2
  } outcome_e;

  logic     [PB_COUNT_W-1:0] held_q         [ FUNCS];
  logic     [    FUNC_W-1:0] owner_q        [BLOCKS];
  logic     [    FUNC_W-1:0] head_func;
  logic                      over_share;
  outcome_e                  outcome;
  counter_e                  reason;
  logic                      has_blocks;
  logic                      deliver_ready;
  logic                      forward_ready;
  logic                      count_needed;
  logic                      release_needed;
  logic                      charge;

  assign head_func = head_verdict_q.func;
  // Views padded to the whole function index range
  localparam int FUNC_SPAN = 1 << FUNC_W;

  // Each function's share test is kept in a flop beside its count, so that
  // only a one-bit select by the head's function stands in front of the
  // outcome
  logic [    FUNCS-1:0] over_q;
  logic [FUNC_SPAN-1:0] over_view;

  // A function past FUNCS has no share, so its frames count as over it
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_over_view
    if (f < FUNCS) begin : g_share
      assign over_view[f] = over_q[f];
    end else begin : g_no_share
      assign over_view[f] = 1'b1;
    end
  end

  assign over_view[FUNC_SPAN-1:NUM_FUNC] = '0;

  assign over_share                      = over_view[head_func];
  assign has_blocks                      = (head_record_q.blocks != '0);

  // End-of-frame errors first, then buffer overflow, then the verdict
  always_comb begin
    outcome = OUT_DROP;
    reason  = head_verdict_q.reason;
    if (head_record_q.mac_error) begin
      reason = CNT_DROP_MAC_ERROR;
    end else if (head_record_q.overflow) begin
      reason = CNT_DROP_OVERFLOW;
    end else if (head_verdict_q.kind == ACT_FORWARD) begin
      outcome = OUT_FORWARD;
      reason  = CNT_RX_FORWARDED;
    end else if (head_verdict_q.kind == ACT_DELIVER) begin
      if (over_share) begin
        reason = CNT_DROP_OVERFLOW;
      end else begin
        outcome = OUT_DELIVER;
      end
    end
  end

  assign count_needed = (outcome != OUT_DELIVER);
  assign release_needed = (outcome == OUT_DROP) && has_blocks;

  assign head_done = head_valid_q && (!count_needed || dispatch_count_ready) &&
      (!release_needed || drop_release_ready) &&
      ((outcome != OUT_FORWARD) || forward_ready) && ((outcome != OUT_DELIVER) || deliver_ready);

  assign dispatch_count_valid = head_valid_q && count_needed &&
      (!release_needed || drop_release_ready) && ((outcome != OUT_FORWARD) || forward_ready);
  assign dispatch_count.func = head_func;
  assign dispatch_count.counter = reason;

  assign drop_release_valid = head_valid_q && release_needed && dispatch_count_ready;
  assign drop_release_block = head_record_q.first_block;

  assign charge = head_done && (outcome == OUT_DELIVER);

  // ===========================================================================
  // Buffer share per function
  // ===========================================================================

  logic [FUNC_W-1:0] uncharge_func;

  assign uncharge_func = owner_q[uncharge_first_block[SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (charge) begin
      owner_q[head_record_q.first_block[SLOT_W-1:0]] <= head_func;
    end
  end

  logic [     FUNCS-1:0] charge_hit;
  logic [     FUNCS-1:0] uncharge_hit;
  logic [PB_COUNT_W-1:0] held_charged [FUNCS];

  // The sums and their share tests are formed ahead of the charge decision,
  // which selects them. A new PB_CAP value takes effect a cycle after its write.
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      charge_hit[f] = charge && (head_func == FUNC_W'(f));
      uncharge_hit[f] = uncharge_valid && (uncharge_func == FUNC_W'(f));
      held_charged[f] = held_q[f] + PB_COUNT_W'(head_record_q.blocks) - PB_COUNT_W'(uncharge_hit[f]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        held_q[f] <= '0;
      end
      over_q <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        if (charge_hit[f]) begin
          held_q[f] <= held_charged[f];
          over_q[f] <= (held_charged[f] > pb_cap[f]);
        end else if (uncharge_hit[f]) begin
          held_q[f] <= held_q[f] - 1'b1;
          over_q[f] <= (held_q[f] - 1'b1 > pb_cap[f]);
        end else begin
          over_q[f] <= (held_q[f] > pb_cap[f]);
        end
      end
    end
  end

  // ===========================================================================
  // Delivery and forwarding queues
  // ===========================================================================

  // Every queued frame holds at least one block, so BLOCKS entries never
  // fill. Delivered frames wait in one list per function.
  rx_frame_t                         deliver_entry;
  forward_job_t                      forward_entry;
  logic         [RECORD_COUNT_W-1:0] forward_count;

  assign deliver_entry.func        = head_func;
  assign deliver_entry.queue       = head_verdict_q.queue;
  assign deliver_entry.block       = head_record_q.first_block;
  assign deliver_entry.length      = head_record_q.length;

  assign forward_entry.first_block = head_record_q.first_block;
  assign forward_entry.length      = head_record_q.length;

  hep_port_deliver #(
    .BLOCKS(BLOCKS),
    .FUNCS (FUNCS)
  ) u_deliver (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .push_valid            (head_valid_q && (outcome == OUT_DELIVER)),
    .push_frame            (deliver_entry),
    .push_ready            (deliver_ready),
    .dmarx_port_func_ready (dmarx_port_func_ready),
    .port_dmarx_frame_valid(port_dmarx_frame_valid),
    .port_dmarx_frame      (port_dmarx_frame),
    .dmarx_port_frame_ready(dmarx_port_frame_ready)
  );

  hep_fifo #(
    .WIDTH  ($bits(forward_job_t)),
    .DEPTH  (BLOCKS),
    .USE_RAM(1'b1)
  ) u_forward_queue (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(head_valid_q && (outcome == OUT_FORWARD) && dispatch_count_ready),
    .push_ready_o(forward_ready),
    .push_data_i (forward_entry),
    .pop_valid_o (forward_job_valid),
    .pop_ready_i (forward_job_ready),
    .pop_data_o  (forward_job),
    .count_o     (forward_count)
  );

  // Room and occupancy are checked by assertion only
  logic unused_queue_state;
  assign unused_queue_state = record_push_ready ^ verdict_push_ready ^ (^verdict_count) ^
      (^forward_count);

endmodule
