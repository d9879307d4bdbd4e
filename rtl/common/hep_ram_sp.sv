// =============================================================================
// hep_ram_sp.sv : single-port RAM wrapper, registered read
// =============================================================================

module hep_ram_sp #(
  parameter  int unsigned DEPTH      = 256,
  parameter  int unsigned WIDTH      = 32,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk,
  input  logic                  req_i,
  input  logic                  write_i,
  input  logic [ADDR_WIDTH-1:0] addr_i,
  input  logic [     WIDTH-1:0] write_data_i,
  output logic [     WIDTH-1:0] read_data_o
);

  // One access per cycle. A read returns its data in the next cycle, and
  // read_data_o is undefined in any cycle that does not follow a read.
  localparam int unsigned FLOP_MAX_BITS = 4096;

`ifdef HEP_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif

  localparam bit USE_MACROS = MACROS_ENABLED && ((DEPTH * WIDTH) > FLOP_MAX_BITS);

  if (USE_MACROS) begin : g_macro
`ifdef HEP_MACROS
    hep_ram_sp_asap7 #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_macro (
      .clk         (clk),
      .req_i       (req_i),
      .write_i     (write_i),
      .addr_i      (addr_i),
      .write_data_i(write_data_i),
      .read_data_o (read_data_o)
    );
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] storage_q   [DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (req_i && write_i) begin
        storage_q[addr_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk) begin
      if (req_i && !write_i) begin
        read_data_q <= storage_q[addr_i];
      end
    end

    assign read_data_o = read_data_q;
  end

endmodule
