// =============================================================================
// hep_ram_1r1w.sv : one-read one-write RAM wrapper, registered read
// =============================================================================

module hep_ram_1r1w #(
  parameter  int unsigned DEPTH      = 256,
  parameter  int unsigned WIDTH      = 32,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk,
  input  logic                  read_i,
  input  logic [ADDR_WIDTH-1:0] read_addr_i,
  output logic [     WIDTH-1:0] read_data_o,
  input  logic                  write_i,
  input  logic [ADDR_WIDTH-1:0] write_addr_i,
  input  logic [     WIDTH-1:0] write_data_i
);

  // A read returns its data in the next cycle, and read_data_o is undefined
  // in any cycle that does not follow a read.
  // A read and a write of the same address in one cycle return the old data.
  localparam int unsigned FLOP_MAX_BITS = 4096;

`ifdef HEP_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif

  localparam bit USE_MACROS = MACROS_ENABLED && ((DEPTH * WIDTH) > FLOP_MAX_BITS);

  if (USE_MACROS) begin : g_macro
`ifdef HEP_MACROS
    hep_ram_1r1w_asap7 #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_macro (
      .clk         (clk),
      .read_i      (read_i),
      .read_addr_i (read_addr_i),
      .read_data_o (read_data_o),
      .write_i     (write_i),
      .write_addr_i(write_addr_i),
      .write_data_i(write_data_i)
    );
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] storage_q   [DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (write_i) begin
        storage_q[write_addr_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk) begin
      if (read_i) begin
        read_data_q <= storage_q[read_addr_i];
      end
    end

    assign read_data_o = read_data_q;
  end

endmodule
