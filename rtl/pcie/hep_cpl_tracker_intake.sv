// =============================================================================
// hep_cpl_tracker_intake.sv : completion header checks and finish events
// =============================================================================

module hep_cpl_tracker_intake
  import hep_pkg::*;
  import hep_cpl_tracker_pkg::*;
#(
  parameter int TAGS       = NUM_TAGS,
  parameter int DONE_DELAY = 4
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush_i,
  input  logic                             tlprx_cpl_valid,
  input  tlp_beat_t                        tlprx_cpl_beat,
  input  cpl_hdr_t                         tlprx_cpl_hdr,
  // Registered beat, header and the state of its tag
  output logic                             beat_valid_o,
  output tlp_beat_t                        beat_o,
  output logic                             sop_o,
  output logic           [      TAG_W-1:0] hdr_tag_o,
  output logic           [       TAGS-1:0] hdr_select_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cpl_tag_state_t                   hdr_state_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // Outcome of the completion at its sop
  output logic                             hdr_tag_ok_o,
  output logic                             accept_o,
  output logic                             unexpected_o,
  output logic                             malformed_o,
  output logic                             error_status_o,
  output logic                             poisoned_o,
  output read_status_e                     error_read_status_o,
  output logic                             finishes_o,
  output logic           [CPL_BYTES_W-1:0] total_o,
  output logic           [CPL_BYTES_W-1:0] received_next_o,
  output logic           [            6:0] start_low_o,
  output logic           [            9:0] dw_addr_o,
  output logic           [            3:0] lines_o,
  output logic                             finish_start_o,
  // Read finished by its last completion, after its lines are written
  output logic                             finish_valid_o,
  output logic           [      TAG_W-1:0] finish_tag_o,
  output read_status_e                     finish_status_o
);

  localparam int MAX_READ_BYTES = MRRS_BYTES_MAX;

  // ===========================================================================
  // Input registers
  // ===========================================================================
  // Some fields of the header are not needed here (requester ID), so
  // unused-bit lint is off on it. The header is checked against its tag in
  // the sop cycle, and the tag state is updated there, so the next completion
  // of the same tag a cycle later sees it. Completions of one request arrive
  // in address order.

  /* verilator lint_off UNUSEDSIGNAL */
  cpl_hdr_t in_hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_o <= 1'b0;
    end else begin
      beat_valid_o <= tlprx_cpl_valid;
    end
  end

  // The tag is also kept decoded, one flop for each tag entry, so that the
  // lookup and the update of the entries do not hang on the tag flops
  always_ff @(posedge clk) begin
    if (tlprx_cpl_valid) begin
      beat_o <= tlprx_cpl_beat;
      if (tlprx_cpl_beat.sop) begin
        in_hdr_q     <= tlprx_cpl_hdr;
        hdr_select_o <= (tlprx_cpl_hdr.tag < TAG_W'(TAGS)) ? TAGS'(1) << tlprx_cpl_hdr.tag : '0;
      end
    end
  end

  assign sop_o     = beat_valid_o && beat_o.sop;
  assign hdr_tag_o = in_hdr_q.tag;

  // ===========================================================================
  // Header checks
  // ===========================================================================

  logic                 has_data;
  logic [         12:0] byte_count;
  logic [         12:0] payload_bytes;
  logic [CPL_BYTES_W:0] remaining;
  logic [         12:0] valid_bytes;
  logic [         13:0] received_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          9:0] rel_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [         12:0] line_end;
  logic                 first;

  always_comb begin
    hdr_tag_ok_o    = in_hdr_q.tag < TAG_W'(TAGS) && hdr_state_i.allocated && hdr_state_i.expecting
                    && hdr_state_i.sent;
    has_data        = in_hdr_q.length_dw != '0;
    error_status_o  = in_hdr_q.status != CPL_SC;
    byte_count      = (in_hdr_q.byte_count == '0) ? 13'd4096 : {1'b0, in_hdr_q.byte_count};
    payload_bytes   = {1'b0, in_hdr_q.length_dw, 2'b00};
    first           = !hdr_state_i.started;
    total_o         = first ? CPL_BYTES_W'(byte_count) : hdr_state_i.total;
    start_low_o     = first ? in_hdr_q.lower_addr : hdr_state_i.start_low;
    remaining       = (CPL_BYTES_W + 1)'(total_o) - (CPL_BYTES_W + 1)'(hdr_state_i.received);

    // Payload starts at the dword that holds the first valid byte
    rel_addr        = 10'(start_low_o[5:0]) + 10'(hdr_state_i.received);
    dw_addr_o       = {rel_addr[9:2], 2'b00};
    valid_bytes     = payload_bytes - 13'(in_hdr_q.lower_addr[1:0]);

    // The count saturates at the total. It is added before the compare, so
    // no subtraction lies ahead of the sum on the tag state path.
    received_sum    = 14'(hdr_state_i.received) + 14'(valid_bytes);
    line_end        = 13'(dw_addr_o[5:0]) + payload_bytes;
    finishes_o      = received_sum >= 14'(total_o);
    received_next_o = finishes_o ? total_o : CPL_BYTES_W'(received_sum);
    lines_o         = 4'(((line_end - 13'd1) >> 6) + 13'd1);

    malformed_o     = 1'b0;
    if (!error_status_o) begin
      if (!has_data || byte_count > 13'(MAX_READ_BYTES)) begin
        malformed_o = 1'b1;
      end
      if (!first && (in_hdr_q.lower_addr != start_low_o + 7'(hdr_state_i.received)
                     || byte_count != 13'(remaining))) begin
        malformed_o = 1'b1;
      end
      // Data beyond the lines allocated to the tag
      if (hdr_state_i.client != CPL_CLIENT_XLATE
          && 13'(dw_addr_o[9:6]) + ((line_end - 1) >> 6) >= 13'(hdr_state_i.lines)) begin
        malformed_o = 1'b1;
      end
    end
  end

  assign accept_o = sop_o && hdr_tag_ok_o && !error_status_o && !malformed_o;
  assign unexpected_o = sop_o && !hdr_tag_ok_o;
  assign poisoned_o = in_hdr_q.poisoned;
  assign error_read_status_o = malformed_o ? RD_MALFORMED
                             : (in_hdr_q.status == CPL_CA) ? RD_CA : RD_UR;

  // ===========================================================================
  // Finish delay line
  // ===========================================================================
  // A read that finishes with data is reported once its last line has been
  // written, which is three cycles after its last beat at most. Error and
  // malformed completions end the read at the sop and take the same delay
  // line, because one beat is either the end of a data read or the sop of an
  // error completion, never both.

  logic         [DONE_DELAY-1:0] delay_valid_q;
  logic         [     TAG_W-1:0] delay_tag_q      [DONE_DELAY];
  read_status_e                  delay_status_q   [DONE_DELAY];
  logic                          pending_finish_q;
  logic         [     TAG_W-1:0] pending_tag_q;
  read_status_e                  pending_status_q;
  logic                          eop_now;
  logic                          sop_finish_data;
  logic                          sop_finish_error;
  read_status_e                  data_status;

  assign eop_now = beat_valid_o && beat_o.eop;
  assign sop_finish_data = accept_o && finishes_o;
  assign sop_finish_error = sop_o && hdr_tag_ok_o && (error_status_o || malformed_o);
  assign data_status = (in_hdr_q.poisoned || hdr_state_i.status == RD_POISON) ? RD_POISON : RD_OK;

  // A read that completes with data is noted at its sop and fires at its eop.
  // A flush (PF reset) drops every finish in flight, because the reads they
  // belong to have ended at the reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_finish_q <= 1'b0;
      pending_tag_q    <= '0;
      pending_status_q <= RD_OK;
    end else if (flush_i) begin
      pending_finish_q <= 1'b0;
    end else if (sop_o) begin
      pending_finish_q <= sop_finish_data;
      pending_tag_q    <= in_hdr_q.tag;
      pending_status_q <= data_status;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else if (flush_i) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {
        delay_valid_q[DONE_DELAY-2:0],
        (eop_now && (sop_o ? sop_finish_data : pending_finish_q)) || sop_finish_error
      };
    end
  end

  always_ff @(posedge clk) begin
    delay_tag_q[0] <= sop_o ? in_hdr_q.tag : pending_tag_q;
    delay_status_q[0] <= sop_finish_error ? error_read_status_o
                       : sop_o ? data_status
                       : pending_status_q;
    for (int d = 1; d < DONE_DELAY; d++) begin
      delay_tag_q[d]    <= delay_tag_q[d-1];
      delay_status_q[d] <= delay_status_q[d-1];
    end
  end

  assign finish_start_o  = sop_finish_data || sop_finish_error;
  assign finish_valid_o  = delay_valid_q[DONE_DELAY-1];
  assign finish_tag_o    = delay_tag_q[DONE_DELAY-1];
  assign finish_status_o = delay_status_q[DONE_DELAY-1];

endmodule
