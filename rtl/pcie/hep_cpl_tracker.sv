// =============================================================================
// hep_cpl_tracker.sv : read tags, completion buffer and reassembly
// =============================================================================

module hep_cpl_tracker
  import hep_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          tlprx_cpl_valid,
  input  tlp_beat_t                     tlprx_cpl_beat,
  input  cpl_hdr_t                      tlprx_cpl_hdr,
  output logic                          cpl_cfg_err_valid,
  output err_event_t                    cpl_cfg_err,
  output logic           [NUM_FUNC-1:0] cpl_cfg_outstanding,
  input  func_ctrl_t                    cfg_func_ctrl,
  output logic           [NUM_FUNC-1:0] cpl_cfg_quiesce_ack,
  output logic           [NUM_FUNC-1:0] cpl_cfg_reset_ack,
  input  logic                          client_cpl_alloc_valid   [NUM_CPL_CLIENTS],
  input  tag_alloc_req_t                client_cpl_alloc         [NUM_CPL_CLIENTS],
  output logic                          cpl_client_alloc_ready   [NUM_CPL_CLIENTS],
  output logic           [   TAG_W-1:0] cpl_client_alloc_tag     [NUM_CPL_CLIENTS],
  output logic                          cpl_client_done_valid    [NUM_CPL_CLIENTS],
  output read_done_t                    cpl_client_done          [NUM_CPL_CLIENTS],
  input  logic                          client_cpl_rd_valid      [NUM_CPL_CLIENTS],
  input  cpl_rd_req_t                   client_cpl_rd            [NUM_CPL_CLIENTS],
  output logic                          cpl_client_rd_data_valid [NUM_CPL_CLIENTS],
  output logic           [  DATA_W-1:0] cpl_client_rd_data       [NUM_CPL_CLIENTS],
  input  logic                          client_cpl_release_valid [NUM_CPL_CLIENTS],
  input  logic           [   TAG_W-1:0] client_cpl_release_tag   [NUM_CPL_CLIENTS],
  input  logic                          dmatx_cpl_reserve_valid,
  input  logic           [CPL_LINE_W:0] dmatx_cpl_reserve_lines,
  output logic                          cpl_dmatx_reserve_ready,
  input  logic                          dmatx_cpl_unreserve_valid,
  input  logic           [CPL_LINE_W:0] dmatx_cpl_unreserve_lines,
  input  reg_req_t                      mmio_reg_req,
  input  logic                          mmio_reg_req_valid,
  output logic                          reg_mmio_rsp_valid,
  output reg_rsp_t                      reg_mmio_rsp
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  // Tags are split by client so that no client can starve another. TX lines
  // are allocated in pairs (even line in bank 0, odd line in bank 1) so that
  // the two lines a completion beat can finish land in different banks. A
  // read with an odd line count wastes one line, at most two per frame, and
  // at most DMA_TX_CTX frames have reads in flight, so the TX banks hold the
  // 384-line reservation plus that waste.

  localparam int TX_TAGS = 80;
  localparam int DESC_TAGS = 32;
  localparam int WALK_TAGS = 16;
  localparam int TX_TAG_BASE = 0;
  localparam int DESC_TAG_BASE = TX_TAGS;
  localparam int WALK_TAG_BASE = TX_TAGS + DESC_TAGS;

  localparam int LINE_INDEX_W = 3;
  localparam int PAIRS_PER_TAG = READ_LINES_MAX / 2;
  localparam int TX_PAIRS = (CPL_TX_LINES + 2 * DMA_TX_CTX) / 2;
  localparam int TX_PAIR_W = $clog2(TX_PAIRS);
  localparam int DESC_PAIRS = DESC_TAGS;
  localparam int DESC_PAIR_W = $clog2(DESC_PAIRS);
  localparam int RESERVE_W = CPL_LINE_W + 1;
  localparam int TIMER_W = 32;
  localparam int COUNT_W = 8;
  localparam int MAX_READ_BYTES = MRRS_BYTES_MAX;
  localparam int BYTES_W = 10;

  localparam logic [7:0] REG_TIMEOUT = 8'h00;
  localparam logic [7:0] REG_STATUS = 8'h08;

  typedef struct packed {
    logic                    allocated;
    logic                    expecting;
    logic                    started;
    logic                    done_sent;
    logic                    orphan;
    logic                    released;
    logic                    finishing;
    cpl_client_e             client;
    logic [FUNC_W-1:0]       func;
    logic [READ_LINES_W-1:0] lines;
    logic [BYTES_W-1:0]      total;
    logic [BYTES_W-1:0]      received;
    logic [6:0]              start_low;
    read_status_e            status;
  } tag_state_t;

  // ===========================================================================
  // Tag state
  // ===========================================================================

  tag_state_t                                    tag_q              [ NUM_TAGS];
  logic       [      TIMER_W-1:0]                tag_stamp_q        [ NUM_TAGS];
  logic       [PAIRS_PER_TAG-1:0][TX_PAIR_W-1:0] tx_pair_map_q      [  TX_TAGS];
  logic       [             63:0]                walk_qword_q       [WALK_TAGS];

  logic       [      TIMER_W-1:0]                now_q;
  logic       [      TIMER_W-1:0]                timeout_q;
  logic       [             15:0]                unexpected_count_q;
  logic                                          pf_reset;

  assign pf_reset = cfg_func_ctrl.reset_req[PF_FUNC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  function automatic cpl_client_e client_of_tag(int tag);
    if (tag < DESC_TAG_BASE) return CPL_CLIENT_DMA_TX;
    if (tag < WALK_TAG_BASE) return CPL_CLIENT_QMGR;
    return CPL_CLIENT_XLATE;
  endfunction

  // ===========================================================================
  // Allocation
  // ===========================================================================
  // Walk and descriptor tags are granted from a free bitmap at once. A TX tag
  // pops its line pairs from the free list one a cycle before the grant,
  // while the client holds its request.

  logic [NUM_TAGS-1:0] tag_free_q;
  logic [   TAG_W-1:0] first_free_desc;
  logic [   TAG_W-1:0] first_free_walk;
  logic [   TAG_W-1:0] first_free_tx;
  logic                any_free_desc;
  logic                any_free_walk;
  logic                any_free_tx;

  always_comb begin
    any_free_desc   = 1'b0;
    any_free_walk   = 1'b0;
    any_free_tx     = 1'b0;
    first_free_desc = '0;
    first_free_walk = '0;
    first_free_tx   = '0;
    for (int t = DESC_TAG_BASE + DESC_TAGS - 1; t >= DESC_TAG_BASE; t--) begin
      if (tag_free_q[t]) begin
        any_free_desc   = 1'b1;
        first_free_desc = TAG_W'(t);
      end
    end
    for (int t = WALK_TAG_BASE + WALK_TAGS - 1; t >= WALK_TAG_BASE; t--) begin
      if (tag_free_q[t]) begin
        any_free_walk   = 1'b1;
        first_free_walk = TAG_W'(t);
      end
    end
    for (int t = TX_TAG_BASE + TX_TAGS - 1; t >= TX_TAG_BASE; t--) begin
      if (tag_free_q[t]) begin
        any_free_tx   = 1'b1;
        first_free_tx = TAG_W'(t);
      end
    end
  end

  // TX pair free list
  logic                          pair_pop;
  logic                          pair_avail;
  logic [         TX_PAIR_W-1:0] pair_head;
  logic                          pair_push;
  logic [         TX_PAIR_W-1:0] pair_push_index;
  logic                          pair_push_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(TX_PAIRS+1)-1:0] pair_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hep_fifo #(
    .WIDTH(TX_PAIR_W),
    .DEPTH(TX_PAIRS)
  ) u_pair_free (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(pair_push),
    .push_ready_o(pair_push_ready),
    .push_data_i (pair_push_index),
    .pop_valid_o (pair_avail),
    .pop_ready_i (pair_pop),
    .pop_data_o  (pair_head),
    .count_o     (pair_count)
  );

  // TX allocation engine
  typedef enum logic [1:0] {
    TX_ALLOC_IDLE,
    TX_ALLOC_POP,
    TX_ALLOC_GRANT
  } tx_alloc_state_e;

  tx_alloc_state_e             tx_alloc_state_q;
  logic            [TAG_W-1:0] tx_alloc_tag_q;
  logic            [      2:0] tx_alloc_pairs_q;
  logic            [      2:0] tx_alloc_popped_q;
  logic                        tx_alloc_start;
  logic            [      2:0] tx_request_pairs;
  logic                        init_done_q;

  assign tx_request_pairs = 3'((client_cpl_alloc[CPL_CLIENT_DMA_TX].lines + 1'b1) >> 1);
  assign tx_alloc_start   = tx_alloc_state_q == TX_ALLOC_IDLE && init_done_q && !pf_reset
                          && client_cpl_alloc_valid[CPL_CLIENT_DMA_TX] && any_free_tx;
  assign pair_pop = tx_alloc_state_q == TX_ALLOC_POP && pair_avail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_alloc_state_q  <= TX_ALLOC_IDLE;
      tx_alloc_tag_q    <= '0;
      tx_alloc_pairs_q  <= '0;
      tx_alloc_popped_q <= '0;
    end else begin
      case (tx_alloc_state_q)
        TX_ALLOC_IDLE: begin
          if (tx_alloc_start) begin
            tx_alloc_state_q  <= TX_ALLOC_POP;
            tx_alloc_tag_q    <= first_free_tx;
            tx_alloc_pairs_q  <= tx_request_pairs;
            tx_alloc_popped_q <= '0;
          end
        end
        TX_ALLOC_POP: begin
          if (pair_pop) begin
            tx_alloc_popped_q <= tx_alloc_popped_q + 1'b1;
            if (tx_alloc_popped_q + 1'b1 == tx_alloc_pairs_q) begin
              tx_alloc_state_q <= TX_ALLOC_GRANT;
            end
          end
        end
        TX_ALLOC_GRANT: begin
          tx_alloc_state_q <= TX_ALLOC_IDLE;
        end
        default: tx_alloc_state_q <= TX_ALLOC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pair_pop) begin
      tx_pair_map_q[tx_alloc_tag_q[$clog2(TX_TAGS)-1:0]][tx_alloc_popped_q[1:0]] <= pair_head;
    end
  end

  // Grants
  logic alloc_grant[NUM_CPL_CLIENTS];

  assign alloc_grant[CPL_CLIENT_DMA_TX] = tx_alloc_state_q == TX_ALLOC_GRANT;
  assign alloc_grant[CPL_CLIENT_QMGR]   = client_cpl_alloc_valid[CPL_CLIENT_QMGR] && any_free_desc
                                        && init_done_q && !pf_reset;
  assign alloc_grant[CPL_CLIENT_XLATE]  = client_cpl_alloc_valid[CPL_CLIENT_XLATE] && any_free_walk
                                        && init_done_q && !pf_reset;

  always_comb begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      cpl_client_alloc_ready[c] = alloc_grant[c];
    end
    cpl_client_alloc_tag[CPL_CLIENT_DMA_TX] = tx_alloc_tag_q;
    cpl_client_alloc_tag[CPL_CLIENT_QMGR]   = first_free_desc;
    cpl_client_alloc_tag[CPL_CLIENT_XLATE]  = first_free_walk;
  end

  // ===========================================================================
  // TX reservation
  // ===========================================================================

  logic [RESERVE_W:0] tx_committed_q;
  logic [RESERVE_W:0] tx_release_lines;

  assign cpl_dmatx_reserve_ready = dmatx_cpl_reserve_valid && !pf_reset
      && (tx_committed_q + (RESERVE_W + 1)'(dmatx_cpl_reserve_lines))
         <= (RESERVE_W + 1)'(CPL_TX_LINES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_committed_q <= '0;
    end else if (pf_reset) begin
      tx_committed_q <= '0;
    end else begin
      tx_committed_q <= tx_committed_q
          + (cpl_dmatx_reserve_ready ? (RESERVE_W + 1)'(dmatx_cpl_reserve_lines) : '0)
          - (dmatx_cpl_unreserve_valid ? (RESERVE_W + 1)'(dmatx_cpl_unreserve_lines) : '0)
          - tx_release_lines;
    end
  end

  // ===========================================================================
  // Completion intake
  // ===========================================================================
  // Some fields of the beat, header and tag state are not needed here (end
  // dword, requester ID, low address bits), so unused-bit lint is off on them.
  // The header is checked against its tag in the sop cycle, and the tag state
  // is updated there, so the next completion of the same tag a cycle later
  // sees it. Completions of one request arrive in address order.

  /* verilator lint_off UNUSEDSIGNAL */
  tlp_beat_t in_beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_hdr_t  in_hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      in_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= tlprx_cpl_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tlprx_cpl_valid) begin
      in_beat_q <= tlprx_cpl_beat;
      if (tlprx_cpl_beat.sop) begin
        in_hdr_q <= tlprx_cpl_hdr;
      end
    end
  end

  logic                         sop;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_state_t                   hdr_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         hdr_tag_ok;
  logic                         hdr_has_data;
  logic                         hdr_error_status;
  logic                         hdr_malformed;
  logic       [           12:0] hdr_byte_count;
  logic       [           12:0] hdr_payload_bytes;
  logic       [      BYTES_W:0] hdr_remaining;
  logic       [           12:0] hdr_valid_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [            9:0] hdr_rel_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [            9:0] hdr_dw_addr;
  logic       [           12:0] hdr_line_end;
  logic                         hdr_first;
  logic                         hdr_finishes;
  logic       [    BYTES_W-1:0] hdr_total;
  logic       [            6:0] hdr_start_low;
  logic       [TAG_INDEX_W-1:0] hdr_tag;

  assign sop     = in_valid_q && in_beat_q.sop;
  assign hdr_tag = in_hdr_q.tag[TAG_INDEX_W-1:0];

  always_comb begin
    hdr_state = tag_q[hdr_tag];
    hdr_tag_ok = in_hdr_q.tag < TAG_W'(NUM_TAGS) && hdr_state.allocated && hdr_state.expecting;
    hdr_has_data = in_hdr_q.length_dw != '0;
    hdr_error_status = in_hdr_q.status != CPL_SC;
    hdr_byte_count = (in_hdr_q.byte_count == '0) ? 13'd4096 : {1'b0, in_hdr_q.byte_count};
    hdr_payload_bytes = {1'b0, in_hdr_q.length_dw, 2'b00};
    hdr_first = !hdr_state.started;
    hdr_total = hdr_first ? BYTES_W'(hdr_byte_count) : hdr_state.total;
    hdr_start_low = hdr_first ? in_hdr_q.lower_addr : hdr_state.start_low;
    hdr_remaining = (BYTES_W + 1)'(hdr_total) - (BYTES_W + 1)'(hdr_state.received);

    // Payload starts at the dword that holds the first valid byte
    hdr_rel_addr = 10'(hdr_start_low[5:0]) + 10'(hdr_state.received);
    hdr_dw_addr = {hdr_rel_addr[9:2], 2'b00};
    hdr_valid_bytes = hdr_payload_bytes - 13'(in_hdr_q.lower_addr[1:0]);
    if (hdr_valid_bytes > 13'(hdr_remaining)) begin
      hdr_valid_bytes = 13'(hdr_remaining);
    end
    hdr_line_end  = 13'(hdr_dw_addr[5:0]) + hdr_payload_bytes;
    hdr_finishes  = hdr_valid_bytes == 13'(hdr_remaining);

    hdr_malformed = 1'b0;
    if (!hdr_error_status) begin
      if (!hdr_has_data || hdr_byte_count > 13'(MAX_READ_BYTES)) begin
        hdr_malformed = 1'b1;
      end
      if (!hdr_first && (in_hdr_q.lower_addr != hdr_start_low + 7'(hdr_state.received)
                         || hdr_byte_count != 13'(hdr_remaining))) begin
        hdr_malformed = 1'b1;
      end
      // Data beyond the lines allocated to the tag
      if (hdr_state.client != CPL_CLIENT_XLATE
          && 13'(hdr_dw_addr[9:6]) + ((hdr_line_end - 1) >> 6) >= 13'(hdr_state.lines)) begin
        hdr_malformed = 1'b1;
      end
    end
  end

  // Intake decision registered with the sop, for the write path and events
  logic cpl_accept;
  logic cpl_unexpected;

  assign cpl_accept     = sop && hdr_tag_ok && !hdr_error_status && !hdr_malformed;
  assign cpl_unexpected = sop && !hdr_tag_ok;

  // ===========================================================================
  // Write path
  // ===========================================================================

  logic [             1:0] line_valid;
  logic [       TAG_W-1:0] line_tag;
  logic [LINE_INDEX_W-1:0] line_index    [2];
  logic [      DATA_W-1:0] line_data     [2];
  logic [  LINE_INDEX_W:0] hdr_lines;
  logic [LINE_INDEX_W-1:0] hdr_line_base;

  assign hdr_lines     = (LINE_INDEX_W + 1)'(((hdr_line_end - 13'd1) >> 6) + 13'd1);
  assign hdr_line_base = LINE_INDEX_W'(hdr_dw_addr[9:6]);

  hep_cpl_tracker_align #(
    .LINE_INDEX_W(LINE_INDEX_W)
  ) u_align (
    .clk            (clk),
    .rst_n          (rst_n),
    .beat_valid_i   (in_valid_q),
    .beat_sop_i     (in_beat_q.sop),
    .beat_eop_i     (in_beat_q.eop),
    .beat_data_i    (in_beat_q.data),
    .tlp_write_i    (cpl_accept && hdr_state.client != CPL_CLIENT_XLATE),
    .tlp_tag_i      (in_hdr_q.tag),
    .tlp_offset_i   (hdr_dw_addr[5:0]),
    .tlp_line_base_i(hdr_line_base),
    .tlp_lines_i    (hdr_lines),
    .line_valid_o   (line_valid),
    .line_tag_o     (line_tag),
    .line_index_o   (line_index),
    .line_data_o    (line_data)
  );

  // Walk entries are taken from the stream directly. A walk read is 8 bytes
  // at an 8-byte aligned address, so it is dwords 3 and 4 of the sop beat.
  localparam int WALK_QWORD_LSB = 96;

  always_ff @(posedge clk) begin
    if (cpl_accept && hdr_state.client == CPL_CLIENT_XLATE) begin
      walk_qword_q[4'(hdr_tag-TAG_INDEX_W'(WALK_TAG_BASE))] <= in_beat_q.data[WALK_QWORD_LSB+:64];
    end
  end

  // Line RAMs: two banks per client region, by line parity
  logic [            1:0] tx_write;
  logic [  TX_PAIR_W-1:0] tx_write_pair   [2];
  logic [     DATA_W-1:0] tx_write_data   [2];
  logic [            1:0] desc_write;
  logic [DESC_PAIR_W-1:0] desc_write_pair;
  logic [     DATA_W-1:0] desc_write_data [2];
  logic                   line_tag_tx;
  logic                   line_tag_desc;

  assign line_tag_tx   = line_tag < TAG_W'(DESC_TAG_BASE);
  assign line_tag_desc = line_tag >= TAG_W'(DESC_TAG_BASE) && line_tag < TAG_W'(WALK_TAG_BASE);

  always_comb begin
    tx_write           = '0;
    desc_write         = '0;
    tx_write_pair[0]   = '0;
    tx_write_pair[1]   = '0;
    tx_write_data[0]   = line_data[0];
    tx_write_data[1]   = line_data[0];
    desc_write_data[0] = line_data[0];
    desc_write_data[1] = line_data[0];
    desc_write_pair    = DESC_PAIR_W'(line_tag - TAG_W'(DESC_TAG_BASE));
    for (int s = 0; s < 2; s++) begin
      logic bank;
      bank = line_index[s][0];
      if (line_valid[s] && line_tag_tx) begin
        tx_write[bank]      = 1'b1;
        tx_write_pair[bank] = tx_pair_map_q[line_tag[$clog2(TX_TAGS)-1:0]][line_index[s][2:1]];
        tx_write_data[bank] = line_data[s];
      end
      if (line_valid[s] && line_tag_desc && line_index[s][2:1] == '0) begin
        desc_write[bank]      = 1'b1;
        desc_write_data[bank] = line_data[s];
      end
    end
  end

  // Client reads: two cycles from request to data
  logic                   tx_read_q;
  logic                   tx_read_bank_q;
  logic                   desc_read_q;
  logic                   desc_read_bank_q;
  logic [     DATA_W-1:0] tx_read_data     [2];
  logic [     DATA_W-1:0] desc_read_data   [2];
  logic [  TX_PAIR_W-1:0] tx_read_pair;
  logic [DESC_PAIR_W-1:0] desc_read_pair;
  logic                   tx_read_bank;
  logic                   desc_read_bank;

  assign tx_read_bank = client_cpl_rd[CPL_CLIENT_DMA_TX].line[0];
  assign tx_read_pair = tx_pair_map_q[client_cpl_rd[CPL_CLIENT_DMA_TX].tag[$clog2(
    TX_TAGS
  )-1:0]][client_cpl_rd[CPL_CLIENT_DMA_TX].line[2:1]];
  assign desc_read_bank = client_cpl_rd[CPL_CLIENT_QMGR].line[0];
  assign desc_read_pair = DESC_PAIR_W'(client_cpl_rd[CPL_CLIENT_QMGR].tag - TAG_W'(DESC_TAG_BASE));

  for (genvar b = 0; b < 2; b++) begin : g_bank
    hep_ram_1r1w #(
      .DEPTH(TX_PAIRS),
      .WIDTH(DATA_W)
    ) u_tx_ram (
      .clk         (clk),
      .read_i      (client_cpl_rd_valid[CPL_CLIENT_DMA_TX] && tx_read_bank == 1'(b)),
      .read_addr_i (tx_read_pair),
      .read_data_o (tx_read_data[b]),
      .write_i     (tx_write[b]),
      .write_addr_i(tx_write_pair[b]),
      .write_data_i(tx_write_data[b])
    );

    hep_ram_1r1w #(
      .DEPTH(DESC_PAIRS),
      .WIDTH(DATA_W)
    ) u_desc_ram (
      .clk         (clk),
      .read_i      (client_cpl_rd_valid[CPL_CLIENT_QMGR] && desc_read_bank == 1'(b)),
      .read_addr_i (desc_read_pair),
      .read_data_o (desc_read_data[b]),
      .write_i     (desc_write[b]),
      .write_addr_i(desc_write_pair),
      .write_data_i(desc_write_data[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_read_q   <= 1'b0;
      desc_read_q <= 1'b0;
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        cpl_client_rd_data_valid[c] <= 1'b0;
      end
    end else begin
      tx_read_q                                   <= client_cpl_rd_valid[CPL_CLIENT_DMA_TX];
      desc_read_q                                 <= client_cpl_rd_valid[CPL_CLIENT_QMGR];
      cpl_client_rd_data_valid[CPL_CLIENT_DMA_TX] <= tx_read_q;
      cpl_client_rd_data_valid[CPL_CLIENT_QMGR]   <= desc_read_q;
      cpl_client_rd_data_valid[CPL_CLIENT_XLATE]  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    tx_read_bank_q   <= tx_read_bank;
    desc_read_bank_q <= desc_read_bank;
    if (tx_read_q) begin
      cpl_client_rd_data[CPL_CLIENT_DMA_TX] <= tx_read_data[tx_read_bank_q];
    end
    if (desc_read_q) begin
      cpl_client_rd_data[CPL_CLIENT_QMGR] <= desc_read_data[desc_read_bank_q];
    end
    cpl_client_rd_data[CPL_CLIENT_XLATE] <= '0;
  end

  // ===========================================================================
  // Read completion events
  // ===========================================================================
  // A read that finishes with data is reported once its last line has been
  // written, which is three cycles after its last beat at most. Error
  // completions report at once. The timeout sweep yields to both.

  localparam int DONE_DELAY = 4;

  logic                          finish_now;
  read_status_e                  finish_status;
  logic         [     TAG_W-1:0] finish_tag;
  logic         [DONE_DELAY-1:0] delay_valid_q;
  logic         [     TAG_W-1:0] delay_tag_q      [DONE_DELAY];
  read_status_e                  delay_status_q   [DONE_DELAY];
  logic                          pending_finish_q;
  logic         [     TAG_W-1:0] pending_tag_q;
  read_status_e                  pending_status_q;
  logic                          eop_now;

  assign eop_now = in_valid_q && in_beat_q.eop;

  // A read that completes with data is noted at its sop and fires at its eop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_finish_q <= 1'b0;
      pending_tag_q    <= '0;
      pending_status_q <= RD_OK;
    end else if (sop) begin
      pending_finish_q <= cpl_accept && hdr_finishes;
      pending_tag_q    <= in_hdr_q.tag;
      pending_status_q <= (in_hdr_q.poisoned || hdr_state.status == RD_POISON) ? RD_POISON : RD_OK;
    end
  end

  logic sop_finish_data;

  assign sop_finish_data = cpl_accept && hdr_finishes;

  // Error and malformed completions end the read at the sop, and take the
  // same delay line, because one beat is either the end of a data read or
  // the sop of an error completion, never both.
  logic         sop_finish_error;
  read_status_e sop_error_status;

  assign sop_finish_error = sop && hdr_tag_ok && (hdr_error_status || hdr_malformed);
  assign sop_error_status = hdr_malformed ? RD_MALFORMED
                          : (in_hdr_q.status == CPL_CA) ? RD_CA : RD_UR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {
        delay_valid_q[DONE_DELAY-2:0],
        (eop_now && (sop ? sop_finish_data : pending_finish_q)) || sop_finish_error
      };
    end
  end

  always_ff @(posedge clk) begin
    delay_tag_q[0] <= sop ? in_hdr_q.tag : pending_tag_q;
    delay_status_q[0] <= sop_finish_error ? sop_error_status
                       : sop ? ((in_hdr_q.poisoned || hdr_state.status == RD_POISON)
                                ? RD_POISON : RD_OK)
                       : pending_status_q;
    for (int d = 1; d < DONE_DELAY; d++) begin
      delay_tag_q[d]    <= delay_tag_q[d-1];
      delay_status_q[d] <= delay_status_q[d-1];
    end
  end


  // Timeout sweep, one tag a cycle
  logic [TAG_INDEX_W-1:0] sweep_q;
  logic                   sweep_expired;
  logic                   sweep_take;
  logic [    TIMER_W-1:0] sweep_age_q;
  logic [TAG_INDEX_W-1:0] sweep_tag_q;
  logic                   sweep_check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q       <= '0;
      sweep_check_q <= 1'b0;
    end else begin
      sweep_check_q <= 1'b0;
      if (!(delay_valid_q[DONE_DELAY-1] || sweep_check_q)) begin
        sweep_q       <= sweep_q + 1'b1;
        sweep_check_q <= tag_q[sweep_q].allocated && tag_q[sweep_q].expecting;
      end
    end
  end

  always_ff @(posedge clk) begin
    sweep_tag_q <= sweep_q;
    sweep_age_q <= now_q - tag_stamp_q[sweep_q];
  end

  // The tag may have finished since it was sampled, so it is checked again
  assign sweep_expired = sweep_check_q && sweep_age_q >= timeout_q
                       && tag_q[sweep_tag_q].allocated && tag_q[sweep_tag_q].expecting
                       && !(sop && hdr_tag == sweep_tag_q);
  assign sweep_take = sweep_expired && !delay_valid_q[DONE_DELAY-1];

  always_comb begin
    finish_now    = 1'b0;
    finish_tag    = '0;
    finish_status = RD_OK;
    if (delay_valid_q[DONE_DELAY-1]) begin
      finish_now    = 1'b1;
      finish_tag    = delay_tag_q[DONE_DELAY-1];
      finish_status = delay_status_q[DONE_DELAY-1];
    end else if (sweep_take) begin
      finish_now    = 1'b1;
      finish_tag    = TAG_W'(sweep_tag_q);
      finish_status = RD_TIMEOUT;
    end
  end

  // Done events. The queue manager drops its reads of a function in quiesce
  // at once, so those tags get no done event and the tracker frees them at
  // their last completion or timeout. TX and walk reads still report, and
  // their clients release them as usual.
  logic finish_orphan;

  assign finish_orphan = cfg_func_ctrl.quiesce_req[tag_q[finish_tag[TAG_INDEX_W-1:0]].func]
                       && tag_q[finish_tag[TAG_INDEX_W-1:0]].client == CPL_CLIENT_QMGR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        cpl_client_done_valid[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        cpl_client_done_valid[c] <= 1'b0;
      end
      if (finish_now && !finish_orphan && !pf_reset) begin
        cpl_client_done_valid[tag_q[finish_tag[TAG_INDEX_W-1:0]].client] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      cpl_client_done[c].tag <= finish_tag;
      cpl_client_done[c].status <= finish_status;
      cpl_client_done[c].first_qword <=
          (finish_tag >= TAG_W'(WALK_TAG_BASE))
          ? walk_qword_q[4'(finish_tag[TAG_INDEX_W-1:0] - TAG_INDEX_W'(WALK_TAG_BASE))] : '0;
    end
  end

  // ===========================================================================
  // Tag bookkeeping
  // ===========================================================================

  logic                   release_event       [NUM_CPL_CLIENTS];
  logic [TAG_INDEX_W-1:0] retire_tag;
  logic                   retire_any;
  logic                   pair_release_idle;
  logic [TAG_INDEX_W-1:0] pair_release_tag_q;
  logic [            2:0] pair_release_left_q;
  logic [            1:0] pair_release_slot_q;

  // A tag retires when no completion is expected and either its client has
  // released it or it is an orphan. One retires a cycle, found by a sweep of
  // its own, because retirement is not on any critical path.
  logic [TAG_INDEX_W-1:0] retire_scan_q;

  always_comb begin
    retire_tag = retire_scan_q;
    retire_any = tag_q[retire_scan_q].allocated && !tag_q[retire_scan_q].expecting
               && (tag_q[retire_scan_q].released || tag_q[retire_scan_q].orphan)
               && !tag_q[retire_scan_q].finishing
               && !(tag_q[retire_scan_q].client == CPL_CLIENT_DMA_TX && !pair_release_idle);
  end

  // TX pairs return one a cycle

  assign pair_release_idle = pair_release_left_q == '0;
  assign pair_push = !pair_release_idle || !init_done_q;
  assign tx_release_lines  = (retire_any && tag_q[retire_tag].client == CPL_CLIENT_DMA_TX)
                           ? (RESERVE_W + 1)'(tag_q[retire_tag].lines) : '0;

  // Pair free list filled with every pair after reset
  logic [TX_PAIR_W:0] init_index_q;

  always_comb begin
    if (!init_done_q) begin
      pair_push_index = init_index_q[TX_PAIR_W-1:0];
    end else begin
      pair_push_index = tx_pair_map_q[pair_release_tag_q[$clog2(TX_TAGS)-1:0]][pair_release_slot_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q         <= 1'b0;
      init_index_q        <= '0;
      retire_scan_q       <= '0;
      pair_release_left_q <= '0;
      pair_release_tag_q  <= '0;
      pair_release_slot_q <= '0;
    end else begin
      if (!init_done_q && pair_push_ready) begin
        init_index_q <= init_index_q + 1'b1;
        if (init_index_q == (TX_PAIR_W + 1)'(TX_PAIRS - 1)) begin
          init_done_q <= 1'b1;
        end
      end
      retire_scan_q <= retire_scan_q + 1'b1;
      if (retire_any && tag_q[retire_tag].client == CPL_CLIENT_DMA_TX) begin
        pair_release_tag_q  <= retire_tag;
        pair_release_left_q <= 3'((tag_q[retire_tag].lines + 1'b1) >> 1);
        pair_release_slot_q <= '0;
      end else if (!pair_release_idle && init_done_q && pair_push_ready) begin
        pair_release_left_q <= pair_release_left_q - 1'b1;
        pair_release_slot_q <= pair_release_slot_q + 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      release_event[c] = client_cpl_release_valid[c];
    end
  end

  // Tag state updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_q <= '1;
      for (int t = 0; t < NUM_TAGS; t++) begin
        tag_q[t] <= '0;
      end
    end else if (pf_reset) begin
      tag_free_q <= '1;
      for (int t = 0; t < NUM_TAGS; t++) begin
        tag_q[t] <= '0;
      end
    end else begin
      // Allocation
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        if (alloc_grant[c]) begin
          logic [TAG_INDEX_W-1:0] t;
          t = cpl_client_alloc_tag[c][TAG_INDEX_W-1:0];
          tag_free_q[t]      <= 1'b0;
          tag_q[t]           <= '0;
          tag_q[t].allocated <= 1'b1;
          tag_q[t].expecting <= 1'b1;
          tag_q[t].client    <= cpl_client_e'(c);
          tag_q[t].func      <= client_cpl_alloc[c].func;
          tag_q[t].lines     <= client_cpl_alloc[c].lines;
          tag_q[t].status    <= RD_OK;
        end
      end
      if (tx_alloc_start) begin
        tag_free_q[first_free_tx[TAG_INDEX_W-1:0]] <= 1'b0;
      end

      // Completion accounting at the sop
      if (sop && hdr_tag_ok) begin
        if (hdr_error_status || hdr_malformed) begin
          tag_q[hdr_tag].expecting <= 1'b0;
          tag_q[hdr_tag].status    <= sop_error_status;
        end else begin
          tag_q[hdr_tag].started   <= 1'b1;
          tag_q[hdr_tag].total     <= hdr_total;
          tag_q[hdr_tag].start_low <= hdr_start_low;
          tag_q[hdr_tag].received  <= hdr_state.received + BYTES_W'(hdr_valid_bytes);
          if (in_hdr_q.poisoned) begin
            tag_q[hdr_tag].status <= RD_POISON;
          end
          if (hdr_finishes) begin
            tag_q[hdr_tag].expecting <= 1'b0;
          end
        end
      end

      // A read between its last completion and its done event
      if (sop && (sop_finish_data || sop_finish_error)) begin
        tag_q[hdr_tag].finishing <= 1'b1;
      end

      // Timeout
      if (sweep_take) begin
        tag_q[sweep_tag_q].expecting <= 1'b0;
        tag_q[sweep_tag_q].status    <= RD_TIMEOUT;
      end

      // Done sent, or orphaned by a quiesce of the function
      if (finish_now) begin
        tag_q[finish_tag[TAG_INDEX_W-1:0]].finishing <= 1'b0;
        if (finish_orphan) begin
          tag_q[finish_tag[TAG_INDEX_W-1:0]].orphan <= 1'b1;
        end else begin
          tag_q[finish_tag[TAG_INDEX_W-1:0]].done_sent <= 1'b1;
        end
      end

      // A descriptor read in flight of a quiescing function gets no done event
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tag_q[t].allocated && !tag_q[t].done_sent && tag_q[t].client == CPL_CLIENT_QMGR
            && cfg_func_ctrl.quiesce_req[tag_q[t].func]) begin
          tag_q[t].orphan <= 1'b1;
        end
      end

      // Release by the client
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        if (release_event[c]) begin
          tag_q[client_cpl_release_tag[c][TAG_INDEX_W-1:0]].released <= 1'b1;
        end
      end

      // Retirement
      if (retire_any) begin
        tag_q[retire_tag].allocated <= 1'b0;
        tag_free_q[retire_tag]      <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      if (alloc_grant[c]) begin
        tag_stamp_q[cpl_client_alloc_tag[c][TAG_INDEX_W-1:0]] <= now_q;
      end
    end
  end

  // ===========================================================================
  // Per-function outstanding reads
  // ===========================================================================

  // A read counts as outstanding until its done event has been given, so a
  // function reset waits for the event and cannot cut it off.
  logic [COUNT_W-1:0] outstanding_q[NUM_FUNC];
  logic [ FUNC_W-1:0] finish_func;

  assign finish_func = tag_q[finish_tag[TAG_INDEX_W-1:0]].func;

  logic [FUNC_W-1:0] sweep_func;

  assign sweep_func = tag_q[sweep_tag_q].func;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        outstanding_q[f] <= '0;
      end
    end else if (pf_reset) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        outstanding_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        logic [COUNT_W-1:0] next;
        next = outstanding_q[f];
        for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
          if (alloc_grant[c] && client_cpl_alloc[c].func == FUNC_W'(f)) next = next + 1'b1;
        end
        if (finish_now && finish_func == FUNC_W'(f)) next = next - 1'b1;
        outstanding_q[f] <= next;
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      cpl_cfg_outstanding[f] = outstanding_q[f] != '0;
    end
  end

  // The tracker frees orphaned tags by itself, so it acknowledges at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_cfg_quiesce_ack <= '0;
      cpl_cfg_reset_ack   <= '0;
    end else begin
      cpl_cfg_quiesce_ack <= cfg_func_ctrl.quiesce_req;
      cpl_cfg_reset_ack   <= cfg_func_ctrl.reset_req;
    end
  end

  // ===========================================================================
  // Errors to AER
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_cfg_err_valid  <= 1'b0;
      unexpected_count_q <= '0;
    end else begin
      cpl_cfg_err_valid <= cpl_unexpected || (sop && hdr_tag_ok && hdr_malformed) || sweep_take;
      if (cpl_unexpected) begin
        unexpected_count_q <= unexpected_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    cpl_cfg_err.header <= in_beat_q.data[127:0];
    cpl_cfg_err.func   <= PF_FUNC[FUNC_W-1:0];
    if (cpl_unexpected) begin
      cpl_cfg_err.kind <= ERR_UNEXPECTED_CPL;
    end else if (sop && hdr_tag_ok && hdr_malformed) begin
      cpl_cfg_err.kind <= ERR_MALFORMED;
      cpl_cfg_err.func <= hdr_state.func;
    end else begin
      cpl_cfg_err.kind   <= ERR_CPL_TIMEOUT;
      cpl_cfg_err.func   <= sweep_func;
      cpl_cfg_err.header <= '0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic       reg_write;
  logic       reg_read;
  logic [7:0] tags_in_use;

  assign reg_write = mmio_reg_req_valid && mmio_reg_req.write && !mmio_reg_req.vf_bar;
  assign reg_read  = mmio_reg_req_valid && !mmio_reg_req.write;

  always_comb begin
    tags_in_use = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      tags_in_use = tags_in_use + 8'(!tag_free_q[t]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= TIMER_W'(CPL_TIMEOUT_DEFAULT);
    end else if (pf_reset) begin
      timeout_q <= TIMER_W'(CPL_TIMEOUT_DEFAULT);
    end else if (reg_write && mmio_reg_req.offset[7:0] == REG_TIMEOUT) begin
      for (int b = 0; b < 4; b++) begin
        if (mmio_reg_req.byte_enable[b]) timeout_q[b*8+:8] <= mmio_reg_req.wdata[b*8+:8];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
    end else begin
      reg_mmio_rsp_valid <= reg_read;
    end
  end

  always_ff @(posedge clk) begin
    reg_mmio_rsp.rdata <= '0;
    if (!mmio_reg_req.vf_bar) begin
      case (mmio_reg_req.offset[7:0])
        REG_TIMEOUT: reg_mmio_rsp.rdata <= 64'(timeout_q);
        REG_STATUS:  reg_mmio_rsp.rdata <= {16'b0, unexpected_count_q, 24'b0, tags_in_use};
        default:     reg_mmio_rsp.rdata <= '0;
      endcase
    end
  end

endmodule
