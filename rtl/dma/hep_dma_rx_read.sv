// =============================================================================
// hep_dma_rx_read.sv : packet buffer reads and write payload realignment
// =============================================================================

module hep_dma_rx_read
  import hep_pkg::*;
#(
  parameter  int unsigned CONTEXTS   = DMA_RX_CTX,
  parameter  int unsigned BEAT_DEPTH = 16,
  parameter  int unsigned TLPS_MAX   = 128,
  localparam int unsigned CTX_W      = $clog2(CONTEXTS)
) (
  input logic clk,
  input logic rst_n,

  // Block of a newly allocated context
  input logic                   init_valid,
  input logic [      CTX_W-1:0] init_ctx,
  input logic [PKT_BLOCK_W-1:0] init_block,

  // Write payloads in egress order
  input  logic             cmd_valid,
  output logic             cmd_ready,
  input  logic [CTX_W-1:0] cmd_ctx,
  input  logic             cmd_port,
  input  logic [      7:0] cmd_offset,
  input  logic [      8:0] cmd_length,

  // Packet buffer read ports
  output logic                        port0_rd_valid,
  output pkt_addr_t                   port0_rd_addr,
  input  logic                        port0_rd_ready,
  input  logic                        port0_rd_data_valid,
  input  logic      [     DATA_W-1:0] port0_rd_data,
  input  logic      [PKT_BLOCK_W-1:0] port0_rd_next_block,
  output logic                        port1_rd_valid,
  output pkt_addr_t                   port1_rd_addr,
  input  logic                        port1_rd_ready,
  input  logic                        port1_rd_data_valid,
  input  logic      [     DATA_W-1:0] port1_rd_data,
  input  logic      [PKT_BLOCK_W-1:0] port1_rd_next_block,

  // Egress payload, released by request acceptance
  input  logic                     req_accept,
  output logic                     data_valid,
  output egress_data_t             data,
  input  logic                     data_ready,
  output logic                     sent_valid,
  output logic         [CTX_W-1:0] sent_ctx
);

  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned BEAT_ENTRY_W = DATA_W + 1 + CTX_W;
  localparam int unsigned AHEAD_W = $clog2(TLPS_MAX + 1);

  // Reads issued but not yet in the beat FIFO: three in the read pipeline,
  // one in the response register, one in the fine shift stage and one
  // pending flush
  localparam int unsigned BEAT_SLACK = 7;
  localparam int unsigned COARSE_W = DATA_W + 64;

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic                   port;
    logic [PKT_BLOCK_W-1:0] block;
    logic                   first;
    logic                   last;
    logic                   flush;
    logic [5:0]             shift;
  } read_meta_t;

  // ===========================================================================
  // Resume block of every context
  // ===========================================================================

  // resume_block holds the block of the context's next payload byte, or,
  // with resume_pending, the block before it until its next pointer returns.
  logic       [PKT_BLOCK_W-1:0] resume_block_q     [CONTEXTS];
  logic       [   CONTEXTS-1:0] resume_pending_q;

  logic                         engine_end;
  logic                         engine_end_pending;
  logic       [PKT_BLOCK_W-1:0] engine_end_block;
  logic                         resolve;
  read_meta_t                   meta_s2;
  logic       [PKT_BLOCK_W-1:0] response_next;
  logic                         response_valid;

  logic                         engine_active_q;
  logic       [      CTX_W-1:0] engine_ctx_q;

  assign resolve = response_valid && resume_pending_q[meta_s2.ctx] &&
                   (resume_block_q[meta_s2.ctx] == meta_s2.block);

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_resume
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        resume_block_q[c]   <= '0;
        resume_pending_q[c] <= 1'b0;
      end else if (init_valid && init_ctx == CTX_W'(c)) begin
        resume_block_q[c]   <= init_block;
        resume_pending_q[c] <= 1'b0;
      end else if (engine_end && engine_ctx_q == CTX_W'(c)) begin
        resume_block_q[c]   <= engine_end_block;
        resume_pending_q[c] <= engine_end_pending;
      end else if (resolve && meta_s2.ctx == CTX_W'(c)) begin
        resume_block_q[c]   <= response_next;
        resume_pending_q[c] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Read engine
  // ===========================================================================

  logic                    engine_port_q;
  logic [ PKT_BLOCK_W-1:0] engine_block_q;
  logic [             1:0] engine_beat_q;
  logic [             3:0] engine_reads_left_q;
  logic                    engine_first_q;
  logic                    engine_flush_q;
  logic [             5:0] engine_shift_q;
  logic                    engine_end_boundary_q;
  logic                    engine_wait_next_q;
  logic [ PKT_BLOCK_W-1:0] engine_next_q;
  logic                    engine_next_valid_q;

  logic                    start;
  logic                    read_valid;
  logic                    fire;
  logic                    last_read;
  logic [             3:0] start_reads;
  logic [             3:0] start_beats;
  logic [             7:0] start_end;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic                    beat_room;
  logic                    port_ready;
  logic                    response_here;
  logic                    next_known;
  logic [ PKT_BLOCK_W-1:0] next_block;

  assign beat_room = (beat_count <= BEAT_COUNT_W'(BEAT_DEPTH - BEAT_SLACK));
  assign start = !engine_active_q && cmd_valid && !resume_pending_q[cmd_ctx];
  assign cmd_ready = start;
  // The port's forwarding takes the buffer read port first. The read is
  // offered whatever the port's ready, which stays off the offer.
  assign port_ready = engine_port_q ? port1_rd_ready : port0_rd_ready;
  assign read_valid = engine_active_q && !engine_wait_next_q && beat_room;
  assign fire = read_valid && port_ready;
  assign last_read = (engine_reads_left_q == 4'd1);

  // Reads span the payload from its offset inside the first beat
  assign start_reads = 4'((10'(cmd_offset[5:0]) + 10'(cmd_length) + 10'd63) >> 6);
  assign start_beats = 4'((10'(cmd_length) + 10'd63) >> 6);
  assign start_end = cmd_offset[7:0] + cmd_length[7:0];

  // Next pointer of the block being read, from a register or this cycle's response
  assign response_here = response_valid && (meta_s2.ctx == engine_ctx_q) &&
                         (meta_s2.block == engine_block_q);
  assign next_known = engine_next_valid_q || response_here;
  assign next_block = engine_next_valid_q ? engine_next_q : response_next;

  // Resume point after the last read of a payload
  assign engine_end = fire && last_read;
  assign engine_end_pending = engine_end_boundary_q && !next_known;
  assign engine_end_block = (engine_end_boundary_q && next_known) ? next_block : engine_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_active_q       <= 1'b0;
      engine_ctx_q          <= '0;
      engine_port_q         <= 1'b0;
      engine_block_q        <= '0;
      engine_beat_q         <= '0;
      engine_reads_left_q   <= '0;
      engine_first_q        <= 1'b0;
      engine_flush_q        <= 1'b0;
      engine_shift_q        <= '0;
      engine_end_boundary_q <= 1'b0;
      engine_wait_next_q    <= 1'b0;
      engine_next_q         <= '0;
      engine_next_valid_q   <= 1'b0;
    end else if (start) begin
      engine_active_q       <= 1'b1;
      engine_ctx_q          <= cmd_ctx;
      engine_port_q         <= cmd_port;
      engine_block_q        <= resume_block_q[cmd_ctx];
      engine_beat_q         <= cmd_offset[7:6];
      engine_reads_left_q   <= start_reads;
      engine_first_q        <= 1'b1;
      engine_flush_q        <= (start_reads == start_beats);
      engine_shift_q        <= cmd_offset[5:0];
      engine_end_boundary_q <= (start_end[7:0] == 8'd0);
      engine_wait_next_q    <= 1'b0;
      engine_next_valid_q   <= 1'b0;
    end else if (fire) begin
      engine_first_q      <= 1'b0;
      engine_reads_left_q <= engine_reads_left_q - 4'd1;
      if (last_read) begin
        engine_active_q <= 1'b0;
      end else if (engine_beat_q == 2'd3) begin
        engine_beat_q       <= 2'd0;
        engine_next_valid_q <= 1'b0;
        if (next_known) begin
          engine_block_q <= next_block;
        end else begin
          engine_wait_next_q <= 1'b1;
        end
      end else begin
        engine_beat_q <= engine_beat_q + 2'd1;
        if (response_here) begin
          engine_next_q       <= response_next;
          engine_next_valid_q <= 1'b1;
        end
      end
    end else if (engine_wait_next_q && response_here) begin
      engine_block_q     <= response_next;
      engine_wait_next_q <= 1'b0;
    end else if (response_here) begin
      engine_next_q       <= response_next;
      engine_next_valid_q <= 1'b1;
    end
  end

  assign port0_rd_valid = read_valid && !engine_port_q;
  assign port1_rd_valid = read_valid && engine_port_q;
  assign port0_rd_addr  = '{block: engine_block_q, beat: engine_beat_q};
  assign port1_rd_addr  = '{block: engine_block_q, beat: engine_beat_q};

  // ===========================================================================
  // Read pipeline, two cycles to the data
  // ===========================================================================

  logic       meta_valid_s1;
  read_meta_t meta_s1;
  logic       meta_valid_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_s1 <= 1'b0;
      meta_valid_s2 <= 1'b0;
    end else begin
      meta_valid_s1 <= fire;
      meta_valid_s2 <= meta_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      meta_s1 <= '{
        ctx: engine_ctx_q,
        port: engine_port_q,
        block: engine_block_q,
        first: engine_first_q,
        last: last_read,
        flush: engine_flush_q,
        shift: engine_shift_q
      };
    end
    if (meta_valid_s1) begin
      meta_s2 <= meta_s1;
    end
  end

  assign response_valid = meta_valid_s2 &&
                          (meta_s2.port ? port1_rd_data_valid : port0_rd_data_valid);
  assign response_next = meta_s2.port ? port1_rd_next_block : port0_rd_next_block;

  // ===========================================================================
  // Realignment
  // ===========================================================================

  logic              beat_valid_s3;
  logic [ CTX_W-1:0] ctx_s3;
  logic              first_s3;
  logic              last_s3;
  logic              flush_s3;
  logic [       5:0] shift_s3;
  logic [DATA_W-1:0] beat_s3;
  logic [DATA_W-1:0] hold_q;
  logic              flush_pending_q;
  logic [       5:0] flush_shift_q;
  logic [ CTX_W-1:0] flush_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s3 <= 1'b0;
    end else begin
      beat_valid_s3 <= response_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (response_valid) begin
      ctx_s3   <= meta_s2.ctx;
      first_s3 <= meta_s2.first;
      last_s3  <= meta_s2.last;
      flush_s3 <= meta_s2.flush;
      shift_s3 <= meta_s2.shift;
      beat_s3  <= meta_s2.port ? port1_rd_data : port0_rd_data;
    end
  end

  // The byte shift is split over two stages to keep an 8-way mux in each,
  // first by 8-byte words and then by bytes
  function automatic logic [COARSE_W-1:0] shift_words(logic [DATA_W-1:0] upper,
                                                      logic [DATA_W-1:0] lower, logic [2:0] words);
    return COARSE_W'({upper, lower} >> {words, 6'b000000});
  endfunction

  // A payload's output beat k joins reads k and k + 1. The beat after the
  // last read is flushed in the next cycle without a response, or together
  // with the first read of the next payload, which gives no beat itself.
  logic                flush_now;
  logic                join_now;
  logic                coarse_valid;
  logic [COARSE_W-1:0] coarse;
  logic [         2:0] coarse_bytes;
  logic                coarse_last;
  logic [   CTX_W-1:0] coarse_ctx;

  assign flush_now    = flush_pending_q && (!beat_valid_s3 || first_s3);
  assign join_now     = beat_valid_s3 && !first_s3;
  assign coarse_valid = flush_now || join_now;

  always_comb begin
    if (join_now) begin
      coarse       = shift_words(beat_s3, hold_q, shift_s3[5:3]);
      coarse_bytes = shift_s3[2:0];
      coarse_last  = last_s3 && !flush_s3;
      coarse_ctx   = ctx_s3;
    end else begin
      coarse       = shift_words('0, hold_q, flush_shift_q[5:3]);
      coarse_bytes = flush_shift_q[2:0];
      coarse_last  = 1'b1;
      coarse_ctx   = flush_ctx_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending_q <= 1'b0;
      flush_shift_q   <= '0;
      flush_ctx_q     <= '0;
    end else if (beat_valid_s3) begin
      flush_pending_q <= last_s3 && flush_s3;
      flush_shift_q   <= shift_s3;
      flush_ctx_q     <= ctx_s3;
    end else if (flush_now) begin
      flush_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s3) begin
      hold_q <= beat_s3;
    end
  end

  // Fine shift
  logic                    push;
  logic [BEAT_ENTRY_W-1:0] push_entry;
  logic [    COARSE_W-1:0] coarse_s4;
  logic [             2:0] bytes_s4;
  logic                    last_s4;
  logic [       CTX_W-1:0] ctx_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push <= 1'b0;
    end else begin
      push <= coarse_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (coarse_valid) begin
      coarse_s4 <= coarse;
      bytes_s4  <= coarse_bytes;
      last_s4   <= coarse_last;
      ctx_s4    <= coarse_ctx;
    end
  end

  assign push_entry = {DATA_W'(coarse_s4 >> {bytes_s4, 3'b000}), last_s4, ctx_s4};

  // ===========================================================================
  // Beat FIFO and egress data
  // ===========================================================================

  logic                    beat_push_ready;
  logic                    beat_pop_valid;
  logic                    beat_pop;
  logic [BEAT_ENTRY_W-1:0] beat_pop_entry;
  logic [     AHEAD_W-1:0] accepted_ahead_q;
  logic                    ahead_open;
  logic                    beat_last;
  logic                    out_load;
  logic                    out_valid_q;
  logic                    out_last_q;
  logic [       CTX_W-1:0] out_ctx_q;
  logic [      DATA_W-1:0] out_data_q;

  hep_fifo #(
    .WIDTH  (BEAT_ENTRY_W),
    .DEPTH  (BEAT_DEPTH),
    .USE_RAM(1'b1)
  ) u_beat_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(push),
    .push_ready_o(beat_push_ready),
    .push_data_i (push_entry),
    .pop_valid_o (beat_pop_valid),
    .pop_ready_i (beat_pop),
    .pop_data_o  (beat_pop_entry),
    .count_o     (beat_count)
  );

  // Beats leave through an output register, so egress sees flops alone. A
  // payload's beats load only once its request has been accepted. A last
  // beat in the output register still counts as ahead, so it is taken off.
  assign beat_last  = beat_pop_entry[CTX_W];
  assign ahead_open = (accepted_ahead_q > AHEAD_W'(out_valid_q && out_last_q));
  assign out_load   = beat_pop_valid && ahead_open && (!out_valid_q || data_ready);
  assign beat_pop   = out_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (data_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= beat_pop_entry[BEAT_ENTRY_W-1-:DATA_W];
      out_last_q <= beat_last;
      out_ctx_q  <= beat_pop_entry[CTX_W-1:0];
    end
  end

  assign data_valid = out_valid_q;
  assign data       = '{data: out_data_q, last: out_last_q};
  assign sent_valid = out_valid_q && data_ready && out_last_q;
  assign sent_ctx   = out_ctx_q;

  // Accepted requests whose payload has not yet left the output register
  // whole. It counts down on the send rather than on the load, to keep the
  // egress ready off the wide load enable. Egress may accept every scheduled
  // write before its payload is read, so the count covers all writes that
  // the contexts may have in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_ahead_q <= '0;
    end else if (req_accept != sent_valid) begin
      accepted_ahead_q <= req_accept ? accepted_ahead_q + 1'b1 : accepted_ahead_q - 1'b1;
    end
  end

endmodule
