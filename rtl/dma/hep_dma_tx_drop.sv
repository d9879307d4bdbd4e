// =============================================================================
// hep_dma_tx_drop.sv : frees frames of quiescing functions outside send order
// =============================================================================

module hep_dma_tx_drop
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame taken from the records
  input  logic       [CHUNK_W-1:0] drop_record,
  input  frame_rec_t               drop_rec,
  output logic                     drop_ready,
  input  logic                     drop_take,

  // Chunk chain and free list, behind the sender's returns
  output logic [CHUNK_W-1:0] walk_chunk,
  input  logic [CHUNK_W-1:0] walk_next,
  input  logic               send_give,
  output logic               give_valid,
  output logic [CHUNK_W-1:0] give_chunk,

  // Frame dropped
  output logic        finish_valid,
  output finish_rec_t finish_rec,
  input  logic        finish_ready
);

  typedef enum logic [1:0] {
    DROP_IDLE,
    DROP_CHUNKS,
    DROP_END
  } drop_state_e;

  // ===========================================================================
  // Chunk walk
  // ===========================================================================

  drop_state_e                    state_q;
  logic        [     CHUNK_W-1:0] chunk_q;
  logic        [SPAN_CHUNK_W-1:0] chunks_left_q;
  logic        [ FRAME_LEN_W+1:0] span_end;
  logic        [SPAN_CHUNK_W-1:0] drop_chunks;
  finish_rec_t                    finish_q;

  // Chunks of the span, as counted at admission
  assign span_end = (FRAME_LEN_W + 2)'(drop_rec.line_offset) + (FRAME_LEN_W + 2)'(drop_rec.length) +
                    (FRAME_LEN_W + 2)'(CHUNK_BYTES - 1);
  assign drop_chunks = SPAN_CHUNK_W'(span_end >> $clog2(CHUNK_BYTES));

  assign drop_ready = (state_q == DROP_IDLE);
  assign walk_chunk = chunk_q;
  assign give_valid = (state_q == DROP_CHUNKS) && !send_give;
  assign give_chunk = chunk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= DROP_IDLE;
      chunk_q       <= '0;
      chunks_left_q <= '0;
    end else begin
      case (state_q)
        DROP_IDLE: begin
          if (drop_take) begin
            chunk_q       <= drop_record;
            chunks_left_q <= drop_chunks;
            state_q       <= DROP_CHUNKS;
          end
        end

        DROP_CHUNKS: begin
          if (give_valid) begin
            chunk_q       <= walk_next;
            chunks_left_q <= chunks_left_q - 1'b1;
            if (chunks_left_q == SPAN_CHUNK_W'(1)) state_q <= DROP_END;
          end
        end

        DROP_END: begin
          if (finish_ready) state_q <= DROP_IDLE;
        end

        default: state_q <= DROP_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Outcome
  // ===========================================================================

  // A frame dropped by the quiesce is not counted, and a failed one keeps its
  // status
  always_ff @(posedge clk) begin
    if (drop_take) begin
      finish_q <= '{
        func: drop_rec.func,
        count: 1'b0,
        counter: CNT_TX_ERROR,
        ring: drop_rec.ring,
        index: drop_rec.index,
        length: '0,
        status: (drop_rec.status == DESC_ST_OK) ? DESC_ST_XLATE : drop_rec.status
      };
    end
  end

  assign finish_valid = (state_q == DROP_END);
  assign finish_rec   = finish_q;

endmodule
