// =============================================================================
// hep_dma_tx_fbuf.sv : TX frame buffer of one port in two banks
// =============================================================================

module hep_dma_tx_fbuf
  import hep_pkg::*;
  import hep_dma_tx_pkg::*;
#(
  parameter  int unsigned CONTEXTS    = DMA_TX_CTX,
  parameter  int unsigned CHUNKS      = FBUF_CHUNKS,
  parameter  int unsigned WRITE_DEPTH = 4,
  localparam int unsigned CTX_W       = $clog2(CONTEXTS),
  localparam int unsigned WRITE_W     = $clog2(WRITE_DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,

  // Line read for MAC TX, data in the next cycle
  input  logic                   read_valid,
  input  logic [FBUF_LINE_W-1:0] read_line,
  output logic [     DATA_W-1:0] read_data,

  // Line write from the completion buffer
  input  logic                   write_valid,
  input  logic [FBUF_LINE_W-1:0] write_line,
  input  logic [     DATA_W-1:0] write_data,
  input  logic [      CTX_W-1:0] write_ctx,
  input  logic                   write_last,
  output logic [    WRITE_W-1:0] write_count,

  // Last line of a read stored
  output logic             stored_valid,
  output logic [CTX_W-1:0] stored_ctx
);

  localparam int unsigned BANK_LINES = CHUNKS * CHUNK_LINES / 2;
  localparam int unsigned BANK_W = $clog2(BANK_LINES);

  typedef struct packed {
    logic [FBUF_LINE_W-1:0] line;
    logic [CTX_W-1:0]       ctx;
    logic                   last;
    logic [DATA_W-1:0]      data;
  } write_t;

  // ===========================================================================
  // Write queue
  // ===========================================================================

  logic   write_push_ready;
  write_t write_entry;
  logic   pending_valid;
  write_t pending;
  logic   pending_go;

  assign write_entry = '{line: write_line, ctx: write_ctx, last: write_last, data: write_data};

  hep_fifo #(
    .WIDTH($bits(write_t)),
    .DEPTH(WRITE_DEPTH)
  ) u_write_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(write_valid),
    .push_ready_o(write_push_ready),
    .push_data_i (write_entry),
    .pop_valid_o (pending_valid),
    .pop_ready_i (pending_go),
    .pop_data_o  (pending),
    .count_o     (write_count)
  );

  // MAC reads go first. The reads of a frame alternate banks, so a write that
  // meets one waits a single cycle.
  assign pending_go = pending_valid && !(read_valid && read_line[0] == pending.line[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_valid <= 1'b0;
      stored_ctx   <= '0;
    end else begin
      stored_valid <= pending_go && pending.last;
      if (pending_go && pending.last) begin
        stored_ctx <= pending.ctx;
      end
    end
  end

  // ===========================================================================
  // Banks by line parity
  // ===========================================================================

  logic [DATA_W-1:0] bank_data   [2];
  logic              read_bank_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic              read_here;
    logic              write_here;
    logic [BANK_W-1:0] address;

    assign read_here  = read_valid && (read_line[0] == 1'(b));
    assign write_here = pending_go && (pending.line[0] == 1'(b));
    assign address    = read_here ? read_line[BANK_W:1] : pending.line[BANK_W:1];

    hep_ram_sp #(
      .DEPTH(BANK_LINES),
      .WIDTH(DATA_W)
    ) u_bank (
      .clk         (clk),
      .req_i       (read_here || write_here),
      .write_i     (!read_here),
      .addr_i      (address),
      .write_data_i(pending.data),
      .read_data_o (bank_data[b])
    );
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_bank_q <= read_line[0];
    end
  end

  // A smaller buffer never reads above its own lines
  if (BANK_W + 1 < FBUF_LINE_W) begin : g_unused
    logic unused_read_line;
    assign unused_read_line = ^read_line[FBUF_LINE_W-1:BANK_W+1];
  end

  assign read_data = bank_data[read_bank_q];

endmodule
