// =============================================================================
// hep_tlp_tx_framer.sv : TLP header build, payload gather and stream out
// =============================================================================

module hep_tlp_tx_framer
  import hep_pkg::*;
#(
  parameter int JOB_DEPTH = 8
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic                                      arb_framer_valid_s1,
  input  egress_req_t                               arb_framer_req_s1,
  input  logic         [$clog2(NUM_EGRESS_SRC)-1:0] arb_framer_src_s1,
  input  logic         [                       7:0] cfg_framer_bus,
  output logic                                      framer_arb_slot_free,
  input  logic                                      src_tlptx_data_valid [NUM_EGRESS_SRC],
  input  egress_data_t                              src_tlptx_data       [NUM_EGRESS_SRC],
  output logic                                      tlptx_src_data_ready [NUM_EGRESS_SRC],
  output logic         [                DATA_W-1:0] pcie_tx_data,
  output logic                                      pcie_tx_sop,
  output logic                                      pcie_tx_eop,
  output logic         [            DW_INDEX_W-1:0] pcie_tx_eop_dw,
  output logic                                      pcie_tx_valid,
  input  logic                                      pcie_tx_ready,
  output logic                                      framer_retire_valid,
  output logic         [                FUNC_W-1:0] framer_retire_func,
  output logic                                      framer_retire_counted
);

  localparam int SRC_W = $clog2(NUM_EGRESS_SRC);
  localparam int BEATS_W = 4;
  localparam int DATA_DEPTH = 8;
  localparam int DATA_COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int HDR_BYTES_3DW = 12;
  localparam int GATHER_COUNT_W = $clog2(JOB_DEPTH + 1);

  typedef struct packed {
    logic [127:0]          header;
    logic [2:0]            shift;
    logic [BEATS_W-1:0]    out_beats;
    logic [BEATS_W-1:0]    src_beats;
    logic [DW_INDEX_W-1:0] eop_dw;
    logic [FUNC_W-1:0]     func;
    logic                  counted;
  } tx_job_t;

  typedef struct packed {
    logic [SRC_W-1:0]   src;
    logic [BEATS_W-1:0] beats;
  } gather_job_t;

  // ===========================================================================
  // Header build
  // ===========================================================================

  egress_req_t        req;
  logic               has_data;
  logic               four_dw;
  logic        [ 1:0] offset;
  logic        [10:0] dwords;
  logic        [10:0] total_minus_one;
  logic        [ 1:0] last_byte;
  logic        [ 3:0] first_mask;
  logic        [ 3:0] last_mask;
  logic        [ 3:0] first_be;
  logic        [ 3:0] last_be;
  logic        [ 9:0] length_field;
  logic        [15:0] own_id;
  logic        [ 7:0] fmt_type;
  logic        [ 2:0] tc;
  logic        [ 2:0] attr;
  logic        [31:0] dw0;
  logic        [31:0] dw1;
  logic        [31:0] dw2;
  logic        [31:0] dw3;
  tx_job_t            job_new;
  gather_job_t        gather_new;

  assign req = arb_framer_req_s1;

  function automatic logic [31:0] dword_swap(logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  always_comb begin
    has_data = (req.kind == EG_MEM_WR) || (req.kind == EG_CPL_D);
    four_dw  = (req.kind == EG_MSG) ||
               ((req.kind inside {EG_MEM_RD, EG_MEM_WR}) && (req.addr[63:32] != '0));
    offset = (req.kind == EG_CPL_D) ? req.cpl_lower_addr[1:0] : req.addr[1:0];

    // Dword length and byte enables
    dwords = 11'((req.byte_count + BYTE_COUNT_W'(offset) + BYTE_COUNT_W'(3)) >> 2);
    last_byte = offset + req.byte_count[1:0] - 2'd1;
    first_mask = 4'b1111 << offset;
    last_mask = 4'b1111 >> (2'd3 - last_byte);
    if (dwords == 11'd1) begin
      first_be = first_mask & last_mask;
      last_be  = 4'b0000;
    end else begin
      first_be = first_mask;
      last_be  = last_mask;
    end
    length_field    = (req.kind inside {EG_MEM_RD, EG_MEM_WR, EG_CPL_D}) ? dwords[9:0] : 10'd0;

    // Beat count and end dword of the whole TLP
    total_minus_one = (four_dw ? 11'd3 : 11'd2) + (has_data ? dwords : 11'd0);

    own_id          = {cfg_framer_bus, 1'b0, req.func};

    case (req.kind)
      EG_MEM_RD: fmt_type = four_dw ? TLP_MRD64 : TLP_MRD32;
      EG_MEM_WR: fmt_type = four_dw ? TLP_MWR64 : TLP_MWR32;
      EG_CPL:    fmt_type = TLP_CPL;
      EG_CPL_D:  fmt_type = TLP_CPLD;
      default:   fmt_type = TLP_MSG;
    endcase

    // Completions copy TC, relaxed ordering and no-snoop of their request.
    // ID-based ordering stays clear, because IDO Completion Enable reads 0.
    tc   = (req.kind inside {EG_CPL, EG_CPL_D}) ? req.cpl_tc : 3'd0;
    attr = (req.kind inside {EG_CPL, EG_CPL_D}) ? {1'b0, req.cpl_attr[1:0]} : 3'd0;

    dw0  = {fmt_type, 1'b0, tc, 1'b0, attr[2], 4'b0000, attr[1:0], 2'b00, length_field};
    dw3  = '0;
    case (req.kind)
      EG_CPL, EG_CPL_D: begin
        dw1 = {own_id, req.cpl_status, 1'b0, req.cpl_byte_count};
        dw2 = {req.cpl_requester_id, req.tag, 1'b0, req.cpl_lower_addr};
      end
      EG_MSG: begin
        dw1 = {own_id, req.tag, req.msg_code};
        dw2 = '0;
      end
      default: begin
        dw1 = {own_id, req.tag, last_be, first_be};
        if (four_dw) begin
          dw2 = req.addr[63:32];
          dw3 = {req.addr[31:2], 2'b00};
        end else begin
          dw2 = {req.addr[31:2], 2'b00};
        end
      end
    endcase

    // Header byte 0 goes out in stream bits 7:0
    job_new.header    = {dword_swap(dw3), dword_swap(dw2), dword_swap(dw1), dword_swap(dw0)};
    job_new.shift     = {four_dw, offset};
    job_new.out_beats = BEATS_W'(total_minus_one[10:4]) + BEATS_W'(1);
    job_new.src_beats = has_data ? BEATS_W'((req.byte_count - 1'b1) >> 6) + BEATS_W'(1) : '0;
    job_new.eop_dw    = total_minus_one[3:0];
    job_new.func      = req.func;
    job_new.counted   = (req.kind inside {EG_MEM_RD, EG_MEM_WR, EG_MSG});

    gather_new.src    = arb_framer_src_s1;
    gather_new.beats  = job_new.src_beats;
  end

  // ===========================================================================
  // Job and gather queues
  // ===========================================================================

  logic                                  job_push_ready;
  logic                                  job_pop_valid;
  logic                                  job_pop;
  tx_job_t                               job_head;
  logic                                  gather_push_ready;
  logic                                  gather_pop_valid;
  logic                                  gather_pop;
  gather_job_t                           gather_head;
  logic        [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic        [$clog2(JOB_DEPTH+1)-1:0] gather_count;

  hep_fifo #(
    .WIDTH  ($bits(tx_job_t)),
    .DEPTH  (JOB_DEPTH),
    .USE_RAM(1'b0)
  ) u_job_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(arb_framer_valid_s1),
    .push_ready_o(job_push_ready),
    .push_data_i (job_new),
    .pop_valid_o (job_pop_valid),
    .pop_ready_i (job_pop),
    .pop_data_o  (job_head),
    .count_o     (job_count)
  );

  hep_fifo #(
    .WIDTH  ($bits(gather_job_t)),
    .DEPTH  (JOB_DEPTH),
    .USE_RAM(1'b0)
  ) u_gather_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(arb_framer_valid_s1 && has_data),
    .push_ready_o(gather_push_ready),
    .push_data_i (gather_new),
    .pop_valid_o (gather_pop_valid),
    .pop_ready_i (gather_pop),
    .pop_data_o  (gather_head),
    .count_o     (gather_count)
  );

  // ===========================================================================
  // Payload gather
  // ===========================================================================

  // Payload is collected whole before its TLP starts, so a slow source can
  // never put an idle beat inside a TLP on the link.
  logic                      data_push_ready;
  logic                      data_push;
  logic [        DATA_W-1:0] data_push_beat;
  logic                      data_pop_valid;
  logic                      data_pop;
  logic [        DATA_W-1:0] data_head;
  logic [  DATA_COUNT_W-1:0] data_count;
  logic [       BEATS_W-1:0] gather_beat_q;
  logic                      gather_last;
  logic [GATHER_COUNT_W-1:0] gathered_jobs_q;
  logic                      stream_take_gathered;

  always_comb begin
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      tlptx_src_data_ready[s] = gather_pop_valid && data_push_ready
                             && (gather_head.src == SRC_W'(s));
    end
  end

  // Source data padded to a power of two, for the index of the gather head
  localparam int SRC_SLOTS = 1 << SRC_W;

  logic              slot_data_valid[SRC_SLOTS];
  logic [DATA_W-1:0] slot_data      [SRC_SLOTS];

  always_comb begin
    for (int s = 0; s < SRC_SLOTS; s++) begin
      slot_data_valid[s] = 1'b0;
      slot_data[s]       = '0;
    end
    for (int s = 0; s < NUM_EGRESS_SRC; s++) begin
      slot_data_valid[s] = src_tlptx_data_valid[s];
      slot_data[s]       = src_tlptx_data[s].data;
    end
  end

  assign data_push = gather_pop_valid && data_push_ready && slot_data_valid[gather_head.src];
  assign data_push_beat = slot_data[gather_head.src];
  assign gather_last = (gather_beat_q == gather_head.beats - 1'b1);
  assign gather_pop = data_push && gather_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_beat_q <= '0;
    end else if (data_push) begin
      gather_beat_q <= gather_last ? '0 : gather_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gathered_jobs_q <= '0;
    end else if (gather_pop != stream_take_gathered) begin
      gathered_jobs_q <= gather_pop ? gathered_jobs_q + 1'b1 : gathered_jobs_q - 1'b1;
    end
  end

  hep_fifo #(
    .WIDTH  (DATA_W),
    .DEPTH  (DATA_DEPTH),
    .USE_RAM(1'b0)
  ) u_data_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(data_push),
    .push_ready_o(data_push_ready),
    .push_data_i (data_push_beat),
    .pop_valid_o (data_pop_valid),
    .pop_ready_i (data_pop),
    .pop_data_o  (data_head),
    .count_o     (data_count)
  );

  // ===========================================================================
  // Stream out
  // ===========================================================================

  logic                  out_free;
  logic                  stream_busy_q;
  tx_job_t               stream_job_q;
  logic    [BEATS_W-1:0] stream_beat_q;
  logic    [ DATA_W-1:0] stream_carry_q;
  logic                  stream_start;
  logic                  stream_emit;
  tx_job_t               stream_job;
  logic    [BEATS_W-1:0] stream_beat;
  logic                  stream_last;
  logic    [ DATA_W-1:0] stream_current;
  logic    [ DATA_W-1:0] stream_previous;
  logic    [ DATA_W-1:0] stream_payload;
  logic    [ DATA_W-1:0] stream_data;
  logic    [ FUNC_W-1:0] out_func_q;
  logic                  out_counted_q;

  assign out_free = !pcie_tx_valid || pcie_tx_ready;
  assign stream_start = !stream_busy_q && job_pop_valid && out_free &&
                        ((job_head.src_beats == '0) || (gathered_jobs_q != '0));
  assign stream_emit = stream_start || (stream_busy_q && out_free);
  assign job_pop = stream_start;
  assign stream_take_gathered = stream_start && (job_head.src_beats != '0);
  assign framer_arb_slot_free = stream_start;

  assign stream_job = stream_busy_q ? stream_job_q : job_head;
  assign stream_beat = stream_busy_q ? stream_beat_q : '0;
  assign stream_last = (stream_beat == stream_job.out_beats - 1'b1);
  assign data_pop = stream_emit && (stream_beat < stream_job.src_beats);

  assign stream_current = data_pop ? data_head : '0;
  assign stream_previous = (stream_beat == '0) ? '0 : stream_carry_q;

  // Payload byte 0 sits at byte 12 + offset (3 DW) or 16 + offset (4 DW)
  function automatic logic [DATA_W-1:0] payload_window(
    logic [DATA_W-1:0] current, logic [DATA_W-1:0] previous, int unsigned shift);
    int unsigned lead;
    lead = (HDR_BYTES_3DW + shift) * 8;
    return (current << lead) | (previous >> (DATA_W - lead));
  endfunction

  always_comb begin
    case (stream_job.shift)
      3'd0:    stream_payload = payload_window(stream_current, stream_previous, 0);
      3'd1:    stream_payload = payload_window(stream_current, stream_previous, 1);
      3'd2:    stream_payload = payload_window(stream_current, stream_previous, 2);
      3'd3:    stream_payload = payload_window(stream_current, stream_previous, 3);
      3'd4:    stream_payload = payload_window(stream_current, stream_previous, 4);
      3'd5:    stream_payload = payload_window(stream_current, stream_previous, 5);
      3'd6:    stream_payload = payload_window(stream_current, stream_previous, 6);
      default: stream_payload = payload_window(stream_current, stream_previous, 7);
    endcase
    stream_data = stream_payload;
    if (stream_beat == '0) begin
      stream_data[127:0] = stream_payload[127:0] | stream_job.header;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_busy_q <= 1'b0;
      stream_beat_q <= '0;
    end else if (stream_emit) begin
      stream_busy_q <= !stream_last;
      stream_beat_q <= stream_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_start) begin
      stream_job_q <= job_head;
    end
    if (stream_emit) begin
      stream_carry_q <= stream_current;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcie_tx_valid <= 1'b0;
    end else if (out_free) begin
      pcie_tx_valid <= stream_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_emit) begin
      pcie_tx_data   <= stream_data;
      pcie_tx_sop    <= (stream_beat == '0);
      pcie_tx_eop    <= stream_last;
      pcie_tx_eop_dw <= stream_last ? stream_job.eop_dw : '0;
      out_func_q     <= stream_job.func;
      out_counted_q  <= stream_job.counted;
    end
  end

  assign framer_retire_valid   = pcie_tx_valid && pcie_tx_ready && pcie_tx_eop;
  assign framer_retire_func    = out_func_q;
  assign framer_retire_counted = out_counted_q;

endmodule
