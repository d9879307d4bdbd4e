// =============================================================================
// hep_queue_mgr_fill.sv : descriptor lines of finished reads into the store
// =============================================================================

module hep_queue_mgr_fill
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic                 clear_all,
  input logic [2**FUNC_W-1:0] quiesce_padded,

  // Slots whose read is done, and the slot table
  input logic                    fill_push,
  input logic [ READ_SLOT_W-1:0] fill_push_slot,
  input logic [  READ_SLOTS-1:0] fill_allowed,
  input logic [RING_INDEX_W-1:0] slot_start    [READ_SLOTS],
  input logic [             3:0] slot_count    [READ_SLOTS],
  input logic [       TAG_W-1:0] slot_tag      [READ_SLOTS],
  input logic [     CHUNK_W-1:0] slot_chunk    [READ_SLOTS],
  input logic [      FUNC_W-1:0] slot_func     [READ_SLOTS],
  input logic [  READ_SLOTS-1:0] slot_failed,
  input logic [  READ_SLOTS-1:0] slot_stale,
  input logic [  READ_SLOTS-1:0] slot_tagged,
  input logic                    wake_push,
  input logic                    prefetch_room,

  // Completion buffer lines
  output logic                     line_rd_valid,
  output cpl_rd_req_t              line_rd,
  input  logic                     line_data_valid,
  input  logic        [DATA_W-1:0] line_data,
  output logic                     line_rd_q1,
  output logic                     line_rd_q2,
  output logic                     line_rd_q3,
  output logic                     tag_release_valid,
  output logic        [ TAG_W-1:0] tag_release,

  // Descriptor store and slot closing
  output logic                    fill_valid,
  output logic [     CHUNK_W-1:0] fill_chunk  [DESC_BATCH],
  output logic [  DESC_BATCH-1:0] fill_lanes,
  output logic [DESC_ENTRY_W-1:0] fill_entry  [DESC_BATCH],
  output logic [ READ_SLOT_W-1:0] fill_slot_q,
  output logic                    fill_closing,
  output logic                    fill_keep,
  output logic                    fill_busy
);

  // Slots whose read is done wait here. Each is read one line a cycle, its
  // descriptors written as the lines return, then its tag is released and it
  // goes to the retire queue. A slot is taken only when the fetch order of
  // its ring allows it.

  logic [ READ_SLOTS-1:0] fill_wait_q;
  logic                   fill_pop;
  logic [READ_SLOT_W-1:0] fill_pick;
  logic                   fill_found;

  always_comb begin
    fill_found = 1'b0;
    fill_pick  = '0;
    for (int s = READ_SLOTS - 1; s >= 0; s--) begin
      if (fill_wait_q[s] && fill_allowed[s]) begin
        fill_found = 1'b1;
        fill_pick  = READ_SLOT_W'(s);
      end
    end
  end

  typedef enum logic [1:0] {
    F_IDLE  = 2'd0,
    F_READ  = 2'd1,
    F_WAIT  = 2'd2,
    F_CLOSE = 2'd3
  } fill_state_e;

  fill_state_e               fill_state_q;
  logic        [CHUNK_W-1:0] fill_chunk_q  [DESC_BATCH];
  logic        [        2:0] fill_first_q;
  logic        [        3:0] fill_end_q;
  logic        [        1:0] fill_line_q;
  logic        [        1:0] fill_lines_q;
  logic        [        1:0] fill_back_q;
  logic                      line_issue;
  logic                      line_index_q1;
  logic                      line_index_q2;
  logic                      line_index_q3;

  assign fill_pop = fill_state_q == F_IDLE && fill_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wait_q <= '0;
    end else if (clear_all) begin
      fill_wait_q <= '0;
    end else begin
      if (fill_pop) fill_wait_q[fill_pick] <= 1'b0;
      if (fill_push) fill_wait_q[fill_push_slot] <= 1'b1;
    end
  end

  // A slot is filled only when its read succeeded and its ring still wants it.
  // A quiescing slot is marked stale a cycle later, and its fill is not kept.
  logic fill_use;
  assign fill_use = !slot_failed[fill_pick] && !slot_stale[fill_pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state_q <= F_IDLE;
      fill_slot_q  <= '0;
      fill_first_q <= '0;
      fill_end_q   <= '0;
      fill_line_q  <= '0;
      fill_lines_q <= '0;
      fill_back_q  <= '0;
    end else if (clear_all) begin
      fill_state_q <= F_IDLE;
    end else begin
      // Lines may return while later lines are still being requested
      if (line_data_valid) fill_back_q <= fill_back_q + 1'b1;

      case (fill_state_q)
        F_IDLE: begin
          if (fill_pop) begin
            fill_slot_q  <= fill_pick;
            fill_first_q <= slot_start[fill_pick][2:0];
            fill_end_q   <= 4'(slot_start[fill_pick][2:0]) + slot_count[fill_pick];
            fill_line_q  <= '0;
            fill_back_q  <= '0;
            fill_lines_q <= 2'(lines_of(slot_start[fill_pick][SLOT_W-1:0], slot_count[fill_pick]));
            fill_state_q <= fill_use ? F_READ : F_CLOSE;
          end
        end
        F_READ: begin
          if (prefetch_room) begin
            fill_line_q <= fill_line_q + 1'b1;
            if (fill_line_q + 1'b1 == fill_lines_q) fill_state_q <= F_WAIT;
          end
        end
        F_WAIT: begin
          if (line_data_valid && fill_back_q + 1'b1 == fill_lines_q) fill_state_q <= F_CLOSE;
        end
        default: begin
          if (fill_closing) fill_state_q <= F_IDLE;
        end
      endcase
    end
  end

  // Each lane of the descriptor store keeps its own write address, loaded
  // only when the read writes that lane, so that no register drives every
  // macro.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DESC_BATCH; lane++) begin
      logic [2:0] first;
      logic [3:0] finish;
      first  = slot_start[fill_pick][2:0];
      finish = 4'(first) + slot_count[fill_pick];
      if (fill_pop && 4'(lane) >= 4'(first) && 4'(lane) < finish) begin
        fill_chunk_q[lane] <= slot_chunk[fill_pick];
      end
    end
  end

  assign fill_chunk    = fill_chunk_q;

  // Line reads leave from registers, so the room check behind them stays
  // inside the unit. Each line returns two cycles after its read leaves,
  // three after it is issued.
  assign line_issue = fill_state_q == F_READ && prefetch_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_rd_q1    <= 1'b0;
      line_rd_q2    <= 1'b0;
      line_rd_q3    <= 1'b0;
      line_index_q1 <= '0;
      line_index_q2 <= '0;
      line_index_q3 <= '0;
      line_rd       <= '0;
    end else begin
      line_rd_q1    <= line_issue;
      line_rd_q2    <= line_rd_q1;
      line_rd_q3    <= line_rd_q2;
      line_index_q1 <= fill_line_q[0];
      line_index_q2 <= line_index_q1;
      line_index_q3 <= line_index_q2;
      if (line_issue) begin
        line_rd.tag  <= slot_tag[fill_slot_q];
        line_rd.line <= (READ_LINES_W - 1)'(fill_line_q);
      end
    end
  end

  assign line_rd_valid = line_rd_q1;

  // Descriptors of the returning line
  logic [2:0] line_first_slot;

  assign line_first_slot = {fill_first_q[2] | line_index_q3, 2'b00};

  always_comb begin
    fill_valid = line_rd_q3 && line_data_valid;
    fill_lanes = '0;
    for (int lane = 0; lane < DESC_BATCH; lane++) begin
      fill_entry[lane] = '0;
    end
    for (int j = 0; j < 4; j++) begin
      logic [2:0] lane;
      lane = line_first_slot + 3'(j);
      if (4'(lane) >= 4'(fill_first_q) && 4'(lane) < fill_end_q) begin
        fill_lanes[lane] = 1'b1;
      end
      fill_entry[lane] = {line_data[j*128+:64], line_data[j*128+64+:16]};
    end
  end

  // Closing: release the tag, queue the retire unless the ring dropped it

  assign fill_closing = fill_state_q == F_CLOSE && !wake_push;
  assign fill_keep    = !slot_stale[fill_slot_q] && !quiesce_padded[slot_func[fill_slot_q]];

  // The tag is released from registers a cycle after the slot closes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_release_valid <= 1'b0;
      tag_release       <= '0;
    end else begin
      tag_release_valid <= fill_closing && slot_tagged[fill_slot_q];
      if (fill_closing) tag_release <= slot_tag[fill_slot_q];
    end
  end

  // ===========================================================================

  assign fill_busy         = fill_state_q != F_IDLE;

endmodule
