// =============================================================================
// hep_cpl_tracker_buffer.sv : completion line RAMs and client reads
// =============================================================================

module hep_cpl_tracker_buffer
  import hep_pkg::*;
  import hep_cpl_tracker_pkg::*;
#(
  parameter  int TX_TAGS   = CPL_TX_TAGS,
  parameter  int DESC_TAGS = 32,
  parameter  int WALK_TAGS = 16,
  parameter  int TX_PAIRS  = (CPL_TX_LINES + TX_TAGS) / 2,
  localparam int TX_PAIR_W = $clog2(TX_PAIRS)
) (
  input  logic                         clk,
  input  logic                         rst_n,
  // Registered completion beats and the decision at their sop
  input  logic                         beat_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  tlp_beat_t                    beat_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                         write_lines_i,
  input  logic                         write_walk_i,
  input  logic        [     TAG_W-1:0] tag_i,
  input  logic        [           9:0] dw_addr_i,
  input  logic        [           3:0] lines_i,
  // Pair of a TX line, and every pair of the tag a client reads
  output logic        [     TAG_W-1:0] lookup_tag_o            [              2],
  output logic        [CPL_SLOT_W-1:0] lookup_slot_o           [              2],
  input  logic        [ TX_PAIR_W-1:0] lookup_pair_i           [              2],
  output logic        [     TAG_W-1:0] read_tag_o,
  input  logic        [ TX_PAIR_W-1:0] read_pairs_i            [ CPL_PAIR_SLOTS],
  // Client line reads
  input  logic                         client_cpl_rd_valid     [NUM_CPL_CLIENTS],
  input  cpl_rd_req_t                  client_cpl_rd           [NUM_CPL_CLIENTS],
  output logic                         cpl_client_rd_data_valid[NUM_CPL_CLIENTS],
  output logic        [    DATA_W-1:0] cpl_client_rd_data      [NUM_CPL_CLIENTS],
  // Walk entry of a finished walk tag
  input  logic        [     TAG_W-1:0] walk_tag_i,
  output logic        [          63:0] walk_qword_o
);

  localparam int DESC_TAG_BASE = TX_TAGS;
  localparam int WALK_TAG_BASE = TX_TAGS + DESC_TAGS;
  localparam int LINE_INDEX_W = 3;
  localparam int DESC_PAIRS = DESC_TAGS;
  localparam int DESC_PAIR_W = $clog2(DESC_PAIRS);
  localparam int WALK_W = $clog2(WALK_TAGS);

  // Walk tag to its entry, clamped into the array for any other tag
  function automatic logic [WALK_W-1:0] walk_index(logic [TAG_W-1:0] tag);
    logic [TAG_W-1:0] offset;
    offset = tag - TAG_W'(WALK_TAG_BASE);
    return (tag >= TAG_W'(WALK_TAG_BASE) && offset < TAG_W'(WALK_TAGS)) ? WALK_W'(offset) : '0;
  endfunction

  // ===========================================================================
  // Alignment to lines
  // ===========================================================================

  logic [       TAG_W-1:0] next_tag;
  logic [LINE_INDEX_W-1:0] next_index [2];
  logic [             1:0] line_valid;
  logic [       TAG_W-1:0] line_tag;
  logic [LINE_INDEX_W-1:0] line_index [2];
  logic [      DATA_W-1:0] line_data  [2];

  hep_cpl_tracker_align #(
    .LINE_INDEX_W(LINE_INDEX_W)
  ) u_align (
    .clk            (clk),
    .rst_n          (rst_n),
    .beat_valid_i   (beat_valid_i),
    .beat_sop_i     (beat_i.sop),
    .beat_eop_i     (beat_i.eop),
    .beat_data_i    (beat_i.data),
    .tlp_write_i    (write_lines_i),
    .tlp_tag_i      (tag_i),
    .tlp_offset_i   (dw_addr_i[5:0]),
    .tlp_line_base_i(LINE_INDEX_W'(dw_addr_i[9:6])),
    .tlp_lines_i    (lines_i),
    .next_tag_o     (next_tag),
    .next_index_o   (next_index),
    .line_valid_o   (line_valid),
    .line_tag_o     (line_tag),
    .line_index_o   (line_index),
    .line_data_o    (line_data)
  );

  // Walk entries are taken from the stream directly. A walk read is 8 bytes
  // at an 8-byte aligned address, so it is dwords 3 and 4 of the sop beat.
  localparam int WALK_QWORD_LSB = 96;

  logic [63:0] walk_qword_q[WALK_TAGS];

  always_ff @(posedge clk) begin
    if (write_walk_i) begin
      walk_qword_q[walk_index(tag_i)] <= beat_i.data[WALK_QWORD_LSB+:64];
    end
  end

  assign walk_qword_o = walk_qword_q[walk_index(walk_tag_i)];

  // ===========================================================================
  // Write path
  // ===========================================================================
  // Two banks per client region, by line parity

  logic [            1:0] tx_write;
  logic [  TX_PAIR_W-1:0] tx_write_pair   [2];
  logic [     DATA_W-1:0] tx_write_data   [2];
  logic [            1:0] desc_write;
  logic [DESC_PAIR_W-1:0] desc_write_pair;
  logic [     DATA_W-1:0] desc_write_data [2];

  // The region and the pair of each line are found in the cycle before the
  // line leaves the aligner, so the RAM write enable and address come from
  // registers
  logic                   line_tx_q;
  logic                   line_desc_q;
  logic [  TX_PAIR_W-1:0] line_pair_q     [2];

  always_ff @(posedge clk) begin
    line_tx_q   <= next_tag < TAG_W'(DESC_TAG_BASE);
    line_desc_q <= next_tag >= TAG_W'(DESC_TAG_BASE) && next_tag < TAG_W'(WALK_TAG_BASE);
  end

  for (genvar s = 0; s < 2; s++) begin : g_lookup
    assign lookup_tag_o[s]  = next_tag;
    assign lookup_slot_o[s] = next_index[s][2:1];
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      line_pair_q[s] <= lookup_pair_i[s];
    end
  end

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
      if (line_valid[s] && line_tx_q) begin
        tx_write[bank]      = 1'b1;
        tx_write_pair[bank] = line_pair_q[s];
        tx_write_data[bank] = line_data[s];
      end
      if (line_valid[s] && line_desc_q && line_index[s][2:1] == '0) begin
        desc_write[bank]      = 1'b1;
        desc_write_data[bank] = line_data[s];
      end
    end
  end

  // ===========================================================================
  // Client reads
  // ===========================================================================

  // Two cycles from request to data. The request and every pair of its tag
  // are registered before the RAM address, and the RAM output reaches the
  // client through the bank mux without a further register.
  logic                           tx_request_q;
  logic        [READ_LINES_W-2:0] tx_request_line_q;
  logic        [   TX_PAIR_W-1:0] tx_request_pairs_q  [CPL_PAIR_SLOTS];
  logic                           desc_request_q;
  cpl_rd_req_t                    desc_request_data_q;
  logic                           tx_read_bank_q;
  logic                           desc_read_bank_q;
  logic        [      DATA_W-1:0] tx_read_data        [             2];
  logic        [      DATA_W-1:0] desc_read_data      [             2];
  logic        [ DESC_PAIR_W-1:0] desc_read_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_request_q   <= 1'b0;
      desc_request_q <= 1'b0;
      for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
        cpl_client_rd_data_valid[c] <= 1'b0;
      end
    end else begin
      tx_request_q                                <= client_cpl_rd_valid[CPL_CLIENT_DMA_TX];
      desc_request_q                              <= client_cpl_rd_valid[CPL_CLIENT_QMGR];
      cpl_client_rd_data_valid[CPL_CLIENT_DMA_TX] <= tx_request_q;
      cpl_client_rd_data_valid[CPL_CLIENT_QMGR]   <= desc_request_q;
      cpl_client_rd_data_valid[CPL_CLIENT_XLATE]  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (client_cpl_rd_valid[CPL_CLIENT_DMA_TX]) begin
      tx_request_line_q  <= client_cpl_rd[CPL_CLIENT_DMA_TX].line;
      tx_request_pairs_q <= read_pairs_i;
    end
    if (client_cpl_rd_valid[CPL_CLIENT_QMGR]) begin
      desc_request_data_q <= client_cpl_rd[CPL_CLIENT_QMGR];
    end
    if (tx_request_q) begin
      tx_read_bank_q <= tx_request_line_q[0];
    end
    if (desc_request_q) begin
      desc_read_bank_q <= desc_request_data_q.line[0];
    end
  end

  assign read_tag_o     = client_cpl_rd[CPL_CLIENT_DMA_TX].tag;
  assign desc_read_pair = DESC_PAIR_W'(desc_request_data_q.tag - TAG_W'(DESC_TAG_BASE));

  for (genvar b = 0; b < 2; b++) begin : g_bank
    hep_ram_1r1w #(
      .DEPTH(TX_PAIRS),
      .WIDTH(DATA_W)
    ) u_tx_ram (
      .clk         (clk),
      .read_i      (tx_request_q && (tx_request_line_q[0] == 1'(b))),
      .read_addr_i (tx_request_pairs_q[tx_request_line_q[2:1]]),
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
      .read_i      (desc_request_q && (desc_request_data_q.line[0] == 1'(b))),
      .read_addr_i (desc_read_pair),
      .read_data_o (desc_read_data[b]),
      .write_i     (desc_write[b]),
      .write_addr_i(desc_write_pair),
      .write_data_i(desc_write_data[b])
    );
  end

  // Data is defined only in the cycle that its valid is high
  assign cpl_client_rd_data[CPL_CLIENT_DMA_TX] = tx_read_data[tx_read_bank_q];
  assign cpl_client_rd_data[CPL_CLIENT_QMGR]   = desc_read_data[desc_read_bank_q];
  assign cpl_client_rd_data[CPL_CLIENT_XLATE]  = '0;

endmodule
