// =============================================================================
// hep_dma_tx_out.sv : TX port streams sharing the completion-buffer read
// =============================================================================

module hep_dma_tx_out
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter  int unsigned CONTEXTS = DMA_TX_CTX,
  localparam int unsigned CTX_W    = $clog2(CONTEXTS)
) (
  input logic clk,
  input logic rst_n,

  // Frames ready to stream
  input  logic          [CONTEXTS-1:0] want_stream,
  input  logic          [CONTEXTS-1:0] ctx_port,
  input  ctx_desc_t                    desc_q     [CONTEXTS],
  input  ctx_progress_t                progress_q [CONTEXTS],
  output logic          [TX_PORTS-1:0] stream_take,
  output logic          [   CTX_W-1:0] stream_ctx [TX_PORTS],

  // Tag table
  output logic [TAG_INDEX_W-1:0] chain_tag   [TX_PORTS],
  input  logic [TAG_INDEX_W-1:0] chain_next  [TX_PORTS],
  input  logic [            9:0] chain_length[TX_PORTS],

  // Frame ends
  output logic             end_valid,
  output logic [CTX_W-1:0] end_ctx,
  input  logic             end_ready,

  // Completion buffer
  output logic                       cpl_rd_valid,
  output cpl_rd_req_t                cpl_rd,
  input  logic                       cpl_rd_data_valid,
  input  logic        [  DATA_W-1:0] cpl_rd_data,
  output logic                       cpl_release_valid,
  output logic        [   TAG_W-1:0] cpl_release_tag,
  output logic                       cpl_unreserve_valid,
  output logic        [CPL_LINE_W:0] cpl_unreserve_lines,
  output logic                       cpl_unreserve_port,

  // Ports
  output logic       port0_valid,
  output axis_beat_t port0_beat,
  input  logic       port0_ready,
  output logic       port1_valid,
  output axis_beat_t port1_beat,
  input  logic       port1_ready
);

  typedef struct packed {
    logic                   port;
    logic                   read;
    logic [TAG_INDEX_W-1:0] tag;
    logic [5:0]             skip;
    logic [6:0]             bytes;
    logic                   read_last;
    logic                   frame_last;
  } line_meta_t;

  logic       [TX_PORTS-1:0] line_request;
  logic       [TX_PORTS-1:0] line_grant;
  logic       [TX_PORTS-1:0] line_read;
  logic       [         2:0] line_index      [TX_PORTS];
  logic       [         5:0] line_skip       [TX_PORTS];
  logic       [         6:0] line_bytes      [TX_PORTS];
  logic       [TX_PORTS-1:0] line_read_last;
  logic       [TX_PORTS-1:0] line_frame_last;
  logic       [TX_PORTS-1:0] end_request;
  logic       [TX_PORTS-1:0] end_grant;
  logic       [   CTX_W-1:0] engine_end_ctx  [TX_PORTS];
  logic       [CPL_LINE_W:0] engine_end_lines[TX_PORTS];
  logic       [TX_PORTS-1:0] data_valid;
  logic       [TX_PORTS-1:0] start_valid;
  logic       [TX_PORTS-1:0] start_ready;
  logic       [TX_PORTS-1:0] start_take;
  logic       [   CTX_W-1:0] start_ctx       [TX_PORTS];
  logic                      port_valid      [TX_PORTS];
  axis_beat_t                port_beat       [TX_PORTS];
  logic                      port_ready      [TX_PORTS];
  line_meta_t                meta_s2;
  logic                      meta_valid_s2;

  assign port_ready[0] = port0_ready;
  assign port_ready[1] = port1_ready;
  assign port0_valid   = port_valid[0];
  assign port0_beat    = port_beat[0];
  assign port1_valid   = port_valid[1];
  assign port1_beat    = port_beat[1];

  // ===========================================================================
  // Port engines
  // ===========================================================================

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_port
    logic [CONTEXTS-1:0] request;

    // Each port streams the frames admitted for it
    assign request = want_stream & ((q == 0) ? ~ctx_port : ctx_port);

    hep_rr_arbiter #(
      .COUNT(CONTEXTS)
    ) u_start_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (start_take[q]),
      .grant_valid(start_valid[q]),
      .grant_index(start_ctx[q])
    );
    assign start_take[q] = start_valid[q] && start_ready[q];

    hep_dma_tx_stream #(
      .CONTEXTS(CONTEXTS)
    ) u_stream (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start_valid[q]),
      .start_ready     (start_ready[q]),
      .start_ctx       (start_ctx[q]),
      .start_first_tag (progress_q[start_ctx[q]].first_tag),
      .start_tags      (progress_q[start_ctx[q]].tags),
      .start_error     (progress_q[start_ctx[q]].status != DESC_ST_OK),
      .start_lines_left(progress_q[start_ctx[q]].lines_left),
      .start_offset    (desc_q[start_ctx[q]].line_offset),
      .chain_tag       (chain_tag[q]),
      .chain_next      (chain_next[q]),
      .chain_length    (chain_length[q]),
      .line_request    (line_request[q]),
      .line_grant      (line_grant[q]),
      .line_read       (line_read[q]),
      .line_index      (line_index[q]),
      .line_skip       (line_skip[q]),
      .line_bytes      (line_bytes[q]),
      .line_read_last  (line_read_last[q]),
      .line_frame_last (line_frame_last[q]),
      .data_valid      (data_valid[q]),
      .data_skip       (meta_s2.skip),
      .data_bytes      (meta_s2.bytes),
      .data_frame_last (meta_s2.frame_last),
      .data            (cpl_rd_data),
      .end_request     (end_request[q]),
      .end_ctx         (engine_end_ctx[q]),
      .end_lines_left  (engine_end_lines[q]),
      .end_grant       (end_grant[q]),
      .port_valid      (port_valid[q]),
      .port_beat       (port_beat[q]),
      .port_ready      (port_ready[q])
    );
  end

  assign stream_take = start_take;
  assign stream_ctx  = start_ctx;

  // ===========================================================================
  // Shared line slot
  // ===========================================================================

  // Grants alternate when both engines ask, so each gets every other slot
  logic line_prefer_q;
  logic line_port;
  logic line_any;

  assign line_any  = (line_request != '0);
  assign line_port = line_request[line_prefer_q] ? line_prefer_q : !line_prefer_q;

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_line_grant
    assign line_grant[q] = line_any && (line_port == 1'(q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_prefer_q <= 1'b0;
    end else if (line_any) begin
      line_prefer_q <= !line_port;
    end
  end

  assign cpl_rd_valid = line_any && line_read[line_port];
  assign cpl_rd       = '{tag: TAG_W'(chain_tag[line_port]), line: line_index[line_port]};

  // ===========================================================================
  // Read pipeline and tag release
  // ===========================================================================

  logic       meta_valid_s1;
  line_meta_t meta_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_s1 <= 1'b0;
      meta_valid_s2 <= 1'b0;
    end else begin
      meta_valid_s1 <= line_any;
      meta_valid_s2 <= meta_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (line_any) begin
      meta_s1 <= '{
        port: line_port,
        read: line_read[line_port],
        tag: chain_tag[line_port],
        skip: line_skip[line_port],
        bytes: line_bytes[line_port],
        read_last: line_read_last[line_port],
        frame_last: line_frame_last[line_port]
      };
    end
    if (meta_valid_s1) begin
      meta_s2 <= meta_s1;
    end
  end

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_data
    assign data_valid[q] = meta_valid_s2 && meta_s2.read && cpl_rd_data_valid &&
                           (meta_s2.port == 1'(q));
  end

  // A tag is freed when the data of its last line has returned, or when its
  // frame is dropped and the tag passes through unread
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_release_valid <= 1'b0;
      cpl_release_tag   <= '0;
    end else begin
      cpl_release_valid <= meta_valid_s2 && meta_s2.read_last;
      if (meta_valid_s2 && meta_s2.read_last) begin
        cpl_release_tag <= TAG_W'(meta_s2.tag);
      end
    end
  end

  // ===========================================================================
  // Frame ends
  // ===========================================================================

  logic end_prefer_q;
  logic end_port;

  assign end_port  = end_request[end_prefer_q] ? end_prefer_q : !end_prefer_q;
  assign end_valid = (end_request != '0) && end_ready;
  assign end_ctx   = engine_end_ctx[end_port];

  for (genvar q = 0; q < TX_PORTS; q++) begin : g_end_grant
    assign end_grant[q] = end_valid && (end_port == 1'(q));
  end

  // Leftover reservation goes back with the frame's end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_prefer_q        <= 1'b0;
      cpl_unreserve_valid <= 1'b0;
      cpl_unreserve_lines <= '0;
      cpl_unreserve_port  <= 1'b0;
    end else begin
      if (end_valid) end_prefer_q <= !end_port;
      cpl_unreserve_valid <= end_valid && (engine_end_lines[end_port] != '0);
      cpl_unreserve_lines <= engine_end_lines[end_port];
      cpl_unreserve_port  <= end_port;
    end
  end

endmodule
