// =============================================================================
// hep_queue_mgr_ring_next.sv : next state of the staged ring
// =============================================================================

module hep_queue_mgr_ring_next
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input  logic                          op2_valid_q,
  // Only the register, retire and commit fields of the operation are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  op_t                           op2_q,
  /* verilator lint_on UNUSEDSIGNAL */
  input  ring_view_t                    view,
  input  logic                          do_reg_ring,
  input  logic                          do_enable,
  input  logic                          do_disable,
  input  logic                          do_reset,
  input  logic                          do_handout,
  input  logic                          do_push,
  input  logic                          do_fetch,
  input  logic                          do_retire,
  input  logic                          do_commit,
  input  logic                          do_free,
  input  logic                          do_idle,
  input  logic                          free_found,
  input  logic       [RING_INDEX_W-1:0] mask,
  input  logic       [RING_INDEX_W-1:0] fetch_next,
  input  logic       [     WSLOT_W-1:0] fetch_wslot,
  input  logic       [RING_INDEX_W-1:0] head_next,
  input  logic       [RING_INDEX_W-1:0] idle_rewind,
  input  logic       [             3:0] size_written,
  input  logic                          chunk_inc,
  input  logic                          chunk_dec,
  input  logic       [     WSLOT_W-1:0] chunk_dec_wslot,
  output ring_view_t                    view_next
);

  always_comb begin
    view_next = view;

    // Chunk accounting
    if (chunk_inc) begin
      view_next.chunk_valid[fetch_wslot] = 1'b1;
      view_next.chunk_count              = view.chunk_count + 1'b1;
    end
    if (chunk_dec) begin
      view_next.chunk_valid[chunk_dec_wslot] = 1'b0;
      view_next.chunk_count                  = view.chunk_count - 1'b1;
    end

    // Register writes
    if (do_reg_ring && op2_q.reg_op.write) begin
      case (op2_q.reg_op.field[1:0])
        2'd0: begin
          if (!view.enable) begin
            if (op2_q.reg_op.dw_enable[0]) view_next.base_low_set = 1'b1;
            if (op2_q.reg_op.dw_enable[1]) view_next.base_high_set = 1'b1;
          end
        end
        2'd1: begin
          if (op2_q.reg_op.dw_enable[0]) begin
            view_next.vector     = op2_q.reg_op.wdata[CTRL_VECTOR_LSB+:VECTOR_W];
            view_next.irq_enable = op2_q.reg_op.wdata[CTRL_IRQ_ENABLE];
            if (!view.enable) view_next.size_log = size_written;
          end
        end
        2'd3: begin
          if (view.enable && op2_q.reg_op.dw_enable[0]) begin
            view_next.tail = op2_q.reg_op.wdata[RING_INDEX_W-1:0] & mask;
          end
        end
        default: ;
      endcase
    end
    if (do_disable) view_next.enable = 1'b0;

    // Enable and reset clear the ring's progress
    if (do_enable || do_reset) begin
      view_next.enable     = do_enable;
      view_next.error      = 1'b0;
      view_next.tail       = '0;
      view_next.fetch      = '0;
      view_next.ready      = '0;
      view_next.handout    = '0;
      view_next.head       = '0;
      view_next.read_count = '0;
      view_next.drain      = view.chunk_count != '0;
      view_next.idle_hold  = 1'b0;
    end

    if (do_handout || do_push) begin
      view_next.handout   = (view.handout + 1'b1) & mask;
      view_next.idle_hold = 1'b0;
    end

    if (do_fetch) begin
      view_next.fetch      = fetch_next;
      view_next.read_count = view.read_count + 1'b1;
    end

    if (do_retire) begin
      view_next.ready      = op2_q.finish;
      view_next.read_count = view.read_count - 1'b1;
      if (op2_q.error) view_next.error = 1'b1;
    end

    if (op2_valid_q && op2_q.kind == OP_WBCOMMIT && op2_q.error) view_next.error = 1'b1;

    if (do_commit) view_next.head = head_next;

    if (do_free && !free_found) view_next.drain = 1'b0;

    // A ring that gave chunks back borrows again only after a hand-out
    if (do_idle) begin
      view_next.fetch     = idle_rewind;
      view_next.ready     = idle_rewind;
      view_next.idle_hold = 1'b1;
    end
  end

endmodule
