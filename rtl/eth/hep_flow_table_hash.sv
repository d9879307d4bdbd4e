// =============================================================================
// hep_flow_table_hash.sv : pipelined CRC-32 bucket hash
// =============================================================================

module hep_flow_table_hash
  import hep_pkg::*;
#(
  parameter int BUCKET_W = FLOW_BUCKET_W
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     key_valid_s0,
  input  flow_key_t                key_s0,
  output logic                     bucket_valid_s2,
  output logic      [BUCKET_W-1:0] bucket0_s2,
  output logic      [BUCKET_W-1:0] bucket1_s2
);

  // ===========================================================================
  // Linear form of the CRC
  // ===========================================================================

  localparam int CRC_W = 32;
  localparam int CHUNKS = 4;
  localparam int CHUNK_W = FLOW_KEY_W / CHUNKS;

  typedef logic [FLOW_KEY_W-1:0][CRC_W-1:0] crc_columns_t;

  function automatic logic [CRC_W-1:0] crc_shift(logic [CRC_W-1:0] crc);
    return {crc[CRC_W-2:0], 1'b0} ^ (crc[CRC_W-1] ? FLOW_CRC_POLY : '0);
  endfunction

  // Column j is the CRC term of key bit j, which has j bits fed after it
  function automatic crc_columns_t crc_columns();
    crc_columns_t             columns;
    logic         [CRC_W-1:0] column;
    column = FLOW_CRC_POLY;
    for (int j = 0; j < FLOW_KEY_W; j++) begin
      columns[j] = column;
      column     = crc_shift(column);
    end
    return columns;
  endfunction

  function automatic logic [CRC_W-1:0] crc_init_term();
    logic [CRC_W-1:0] crc;
    crc = '1;
    for (int j = 0; j < FLOW_KEY_W; j++) begin
      crc = crc_shift(crc);
    end
    return crc;
  endfunction

  localparam crc_columns_t CRC_COLUMNS = crc_columns();
  localparam logic [CRC_W-1:0] CRC_INIT_TERM = crc_init_term();

  // ===========================================================================
  // Stage 1: partial XOR per chunk
  // ===========================================================================

  logic [FLOW_KEY_W-1:0]            key_bits;
  logic [    CHUNKS-1:0][CRC_W-1:0] partial_s0;
  logic [    CHUNKS-1:0][CRC_W-1:0] partial_s1;
  logic                             key_valid_s1;

  assign key_bits = key_s0;

  always_comb begin
    partial_s0 = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      for (int j = c * CHUNK_W; j < (c + 1) * CHUNK_W; j++) begin
        if (key_bits[j]) begin
          partial_s0[c] = partial_s0[c] ^ CRC_COLUMNS[j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_s1 <= 1'b0;
    end else begin
      key_valid_s1 <= key_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (key_valid_s0) begin
      partial_s1 <= partial_s0;
    end
  end

  // ===========================================================================
  // Stage 2: combine and index
  // ===========================================================================

  logic [CRC_W-1:0] crc_s1;

  always_comb begin
    crc_s1 = CRC_INIT_TERM;
    for (int c = 0; c < CHUNKS; c++) begin
      crc_s1 = crc_s1 ^ partial_s1[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_valid_s2 <= 1'b0;
    end else begin
      bucket_valid_s2 <= key_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (key_valid_s1) begin
      bucket0_s2 <= crc_s1[BUCKET_W-1:0];
      bucket1_s2 <= crc_s1[16+:BUCKET_W];
    end
  end

endmodule
