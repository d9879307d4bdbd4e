// =============================================================================
// hep_port_forward.sv : read-out of forwarded frames to the peer
// =============================================================================

module hep_port_forward
  import hep_pkg::*;
  import hep_port_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             forward_job_valid,
  input  forward_job_t                     forward_job,
  output logic                             forward_job_ready,
  output logic                             forward_read,
  output logic         [PKT_BLOCK_W+2-1:0] forward_read_address,
  input  logic         [       DATA_W-1:0] ram_read_data,
  output logic         [  PKT_BLOCK_W-1:0] forward_lookup_block,
  input  logic         [  PKT_BLOCK_W-1:0] forward_lookup_next,
  output logic                             forward_release_valid,
  output logic         [  PKT_BLOCK_W-1:0] forward_release_block,
  input  logic                             forward_release_ready,
  output logic                             port_peer_fwd_valid,
  output axis_beat_t                       port_peer_fwd_beat,
  input  logic                             peer_port_fwd_ready
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // ===========================================================================
  // Frame walk
  // ===========================================================================

  logic                    active_q;
  logic [ PKT_BLOCK_W-1:0] block_q;
  logic [             1:0] beat_q;
  logic [BEAT_COUNT_W-1:0] beats_left_q;
  logic [             5:0] tail_q;
  logic                    release_pending_q;
  logic [ PKT_BLOCK_W-1:0] release_block_q;
  logic [ OUT_COUNT_W-1:0] out_count;
  logic                    in_flight_s1;
  logic                    in_flight_s2;
  logic                    issue;
  logic                    last_beat;
  logic [BEAT_COUNT_W-1:0] job_beats;

  // The reads in flight, at most two, plus the queued beats must fit the
  // output queue
  assign forward_read = active_q && ({1'b0, out_count} + (OUT_COUNT_W + 1)'(in_flight_s1) +
                                     (OUT_COUNT_W + 1)'(in_flight_s2) <
                                     (OUT_COUNT_W + 1)'(OUT_DEPTH));
  assign issue = forward_read;
  assign forward_read_address = {block_q, beat_q};
  assign last_beat = (beats_left_q == BEAT_COUNT_W'(1));

  assign forward_job_ready = !active_q && !release_pending_q;
  assign job_beats = BEAT_COUNT_W'((forward_job.length + FRAME_LEN_W'(BEAT_BYTES - 1)) >> 6);

  assign forward_lookup_block = block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (forward_job_valid && forward_job_ready) begin
      active_q <= 1'b1;
    end else if (issue && last_beat) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (forward_job_valid && forward_job_ready) begin
      block_q         <= forward_job.first_block;
      beat_q          <= '0;
      beats_left_q    <= job_beats;
      tail_q          <= forward_job.length[5:0];
      release_block_q <= forward_job.first_block;
    end else if (issue) begin
      beat_q       <= beat_q + 2'd1;
      beats_left_q <= beats_left_q - 1'b1;
      if (beat_q == 2'd3) begin
        block_q <= forward_lookup_next;
      end
    end
  end

  // The blocks go back once the last read has been issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pending_q <= 1'b0;
    end else if (issue && last_beat) begin
      release_pending_q <= 1'b1;
    end else if (forward_release_ready) begin
      release_pending_q <= 1'b0;
    end
  end

  assign forward_release_valid = release_pending_q;
  assign forward_release_block = release_block_q;

  // ===========================================================================
  // Read data to the output queue
  // ===========================================================================

  // s1 RAM read, s2 data from the RAM into the queue
  logic                        last_s1;
  logic                        last_s2;
  logic       [BEAT_BYTES-1:0] keep_s1;
  logic       [BEAT_BYTES-1:0] keep_s2;
  axis_beat_t                  out_beat;
  logic                        out_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_s1 <= 1'b0;
      in_flight_s2 <= 1'b0;
    end else begin
      in_flight_s1 <= issue;
      in_flight_s2 <= in_flight_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      last_s1 <= last_beat;
      keep_s1 <= (last_beat && (tail_q != '0)) ? BEAT_BYTES'((65'(1) << tail_q) - 65'(1)) : '1;
    end
    if (in_flight_s1) begin
      last_s2 <= last_s1;
      keep_s2 <= keep_s1;
    end
  end

  assign out_beat.data = ram_read_data;
  assign out_beat.keep = keep_s2;
  assign out_beat.last = last_s2;
  assign out_beat.user = 1'b0;

  hep_fifo #(
    .WIDTH  ($bits(axis_beat_t)),
    .DEPTH  (OUT_DEPTH),
    .USE_RAM(1'b0)
  ) u_out_queue (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(in_flight_s2),
    .push_ready_o(out_push_ready),
    .push_data_i (out_beat),
    .pop_valid_o (port_peer_fwd_valid),
    .pop_ready_i (peer_port_fwd_ready),
    .pop_data_o  (port_peer_fwd_beat),
    .count_o     (out_count)
  );

  logic unused_push_ready;
  assign unused_push_ready = out_push_ready;

endmodule
