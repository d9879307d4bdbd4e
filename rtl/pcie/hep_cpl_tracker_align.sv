// =============================================================================
// hep_cpl_tracker_align.sv : completion payload to address-aligned lines
// =============================================================================

module hep_cpl_tracker_align
  import hep_pkg::*;
#(
  parameter int LINE_INDEX_W = 3
) (
  input  logic                    clk,
  input  logic                    rst_n,
  // Beats of accepted completions, with the context of their TLP on sop
  input  logic                    beat_valid_i,
  input  logic                    beat_sop_i,
  input  logic                    beat_eop_i,
  input  logic [      DATA_W-1:0] beat_data_i,
  input  logic                    tlp_write_i,
  input  logic [       TAG_W-1:0] tlp_tag_i,
  input  logic [             5:0] tlp_offset_i,
  input  logic [LINE_INDEX_W-1:0] tlp_line_base_i,
  input  logic [  LINE_INDEX_W:0] tlp_lines_i,
  // Up to two consecutive lines a cycle, the older one in slot 0
  output logic [       TAG_W-1:0] next_tag_o,
  output logic [LINE_INDEX_W-1:0] next_index_o   [2],
  output logic [             1:0] line_valid_o,
  output logic [       TAG_W-1:0] line_tag_o,
  output logic [LINE_INDEX_W-1:0] line_index_o   [2],
  output logic [      DATA_W-1:0] line_data_o    [2]
);

  // ===========================================================================
  // Byte offset of the stream against address lines
  // ===========================================================================
  // Payload byte j sits at stream byte 12 + j (3 DW header) and at line byte
  // offset + j. A line is taken from two stream beats {high, low} starting at
  // byte shift = (12 - offset) mod 64, where a shift of 0 means 64. Beat 0 of a
  // TLP never writes, so the flush of one TLP never meets the next TLP's lines.

  localparam int HEADER_BYTES = 12;
  localparam int SHIFT_W = 7;

  typedef struct packed {
    logic                    active;
    logic                    write;
    logic                    late;
    logic [TAG_W-1:0]        tag;
    logic [SHIFT_W-1:0]      shift;
    logic [LINE_INDEX_W-1:0] line_base;
    logic [LINE_INDEX_W:0]   lines;
    logic [LINE_INDEX_W:0]   beat;
  } context_t;

  // In the active context, beat is the index of the last beat taken. In the
  // flush context it is the number of beats of the TLP.

  function automatic logic [DATA_W-1:0] funnel(logic [DATA_W-1:0] upper, logic [DATA_W-1:0] lower,
                                               logic [SHIFT_W-1:0] byte_shift);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*DATA_W-1:0] both;
    /* verilator lint_on UNUSEDSIGNAL */
    both = {upper, lower} >> {byte_shift, 3'b000};
    // The shift is at most 64 bytes, so the upper half never reaches the output
    return both[DATA_W-1:0];
  endfunction

  context_t              active_q;
  context_t              flush_q;
  logic     [DATA_W-1:0] prev_beat_q;
  logic     [DATA_W-1:0] flush_beat_q;
  context_t              next_context;

  // Context of a TLP starting in this beat
  always_comb begin
    logic [5:0] shift_low;
    shift_low              = 6'(HEADER_BYTES) - tlp_offset_i;
    next_context.active    = 1'b1;
    next_context.write     = tlp_write_i;
    next_context.late      = tlp_offset_i >= 6'(HEADER_BYTES);
    next_context.tag       = tlp_tag_i;
    next_context.shift     = (shift_low == '0) ? SHIFT_W'(64) : SHIFT_W'(shift_low);
    next_context.line_base = tlp_line_base_i;
    next_context.lines     = tlp_lines_i;
    next_context.beat      = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      flush_q  <= '0;
    end else begin
      flush_q.active <= 1'b0;
      if (beat_valid_i) begin
        if (beat_sop_i) begin
          active_q <= next_context;
        end else begin
          active_q.beat <= active_q.beat + 1'b1;
        end
        if (beat_eop_i) begin
          flush_q <= beat_sop_i ? next_context : active_q;
          flush_q.active <= 1'b1;
          flush_q.beat    <= beat_sop_i ? (LINE_INDEX_W + 1)'(1) : active_q.beat + (LINE_INDEX_W + 1)'(2);
          active_q.active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      prev_beat_q <= beat_data_i;
      if (beat_eop_i) begin
        flush_beat_q <= beat_data_i;
      end
    end
  end

  // ===========================================================================
  // Line selection
  // ===========================================================================
  // For a TLP with beats 0..B-1 and its flush cycle after eop:
  //   offset < 12 : beat n writes line n-1, the flush writes line B-1
  //   offset >= 12: beat 1 writes lines 0 and 1, beat n > 1 writes line n,
  //                 the flush writes line B (and line 0 as well when B = 1)

  logic                    beat_live;
  logic [  LINE_INDEX_W:0] beat_number;
  logic [             1:0] want;
  logic [  LINE_INDEX_W:0] relative    [2];
  logic [      DATA_W-1:0] high        [2];
  logic [      DATA_W-1:0] low         [2];
  logic [     SHIFT_W-1:0] shift;
  logic [       TAG_W-1:0] tag;
  logic [LINE_INDEX_W-1:0] line_base;
  logic [  LINE_INDEX_W:0] lines;
  logic                    write;

  assign beat_live   = beat_valid_i && !beat_sop_i && active_q.active;
  assign beat_number = active_q.beat + 1'b1;

  always_comb begin
    want        = '0;
    relative[0] = '0;
    relative[1] = '0;
    high[0]     = prev_beat_q;
    low[0]      = '0;
    high[1]     = beat_data_i;
    low[1]      = prev_beat_q;
    shift       = active_q.shift;
    tag         = active_q.tag;
    line_base   = active_q.line_base;
    lines       = active_q.lines;
    write       = active_q.write;

    if (flush_q.active) begin
      // Flush of the TLP that ended in the previous beat
      shift     = flush_q.shift;
      tag       = flush_q.tag;
      line_base = flush_q.line_base;
      lines     = flush_q.lines;
      write     = flush_q.write;
      high[0]   = flush_beat_q;
      low[0]    = '0;
      high[1]   = '0;
      low[1]    = flush_beat_q;
      if (!flush_q.late) begin
        want[1]     = 1'b1;
        relative[1] = flush_q.beat - 1'b1;
      end else begin
        want[1]     = 1'b1;
        relative[1] = flush_q.beat;
        if (flush_q.beat == (LINE_INDEX_W + 1)'(1)) begin
          want[0]     = 1'b1;
          relative[0] = '0;
        end
      end
    end else if (beat_live) begin
      if (!active_q.late) begin
        want[1]     = 1'b1;
        relative[1] = beat_number - 1'b1;
      end else begin
        want[1]     = 1'b1;
        relative[1] = beat_number;
        if (beat_number == (LINE_INDEX_W + 1)'(1)) begin
          want[0]     = 1'b1;
          relative[0] = '0;
        end
      end
    end
  end

  // Tag and lines of the next output, for the pair lookup ahead of the write
  assign next_tag_o = tag;

  for (genvar s = 0; s < 2; s++) begin : g_next
    assign next_index_o[s] = line_base + LINE_INDEX_W'(relative[s]);
  end

  // Registered output. A flush and a live beat never meet, because the beat
  // after an eop is a sop, which writes nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_o <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        line_valid_o[s] <= want[s] && write && relative[s] < lines;
      end
    end
  end

  always_ff @(posedge clk) begin
    line_tag_o <= next_tag_o;
    for (int s = 0; s < 2; s++) begin
      line_index_o[s] <= next_index_o[s];
      line_data_o[s]  <= funnel(high[s], low[s], shift);
    end
  end

endmodule
