// =============================================================================
// hep_ram_1r1w_asap7.sv : one-read one-write RAM tiled from ASAP7 register files
// =============================================================================

module hep_ram_1r1w_asap7 #(
  parameter  int unsigned DEPTH      = 1024,
  parameter  int unsigned WIDTH      = 64,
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

  // ---------------------------------------------------------------------------
  // Macro table
  // ---------------------------------------------------------------------------

  // Footprints are the LEF outlines grown by the 2 um placement halo, in
  // thousandths of a square micron.
  localparam int unsigned MACRO_COUNT = 3;

  function automatic longint unsigned macro_depth(int unsigned index);
    case (index)
      0:       return 128;  // fakeregfile_128x64
      1:       return 64;  // fakeregfile_64x64
      2:       return 32;  // fakeregfile_32x46
      default: return 1;
    endcase
  endfunction

  function automatic longint unsigned macro_width(int unsigned index);
    case (index)
      0:       return 64;
      1:       return 64;
      2:       return 46;
      default: return 1;
    endcase
  endfunction

  function automatic longint unsigned macro_footprint(int unsigned index);
    case (index)
      0:       return 464736;
      1:       return 395520;
      2:       return 209664;
      default: return 0;
    endcase
  endfunction

  // Least total footprint, then fewest macros
  function automatic int unsigned pick_macro();
    longint unsigned best_footprint = 0;
    longint unsigned best_count = 0;
    int unsigned     best = 0;
    for (int unsigned index = 0; index < MACRO_COUNT; index++) begin
      longint unsigned rows = (64'(DEPTH) + macro_depth(index) - 1) / macro_depth(index);
      longint unsigned cols = (64'(WIDTH) + macro_width(index) - 1) / macro_width(index);
      longint unsigned count = rows * cols;
      longint unsigned footprint = count * macro_footprint(index);
      if (index == 0 || footprint < best_footprint ||
          (footprint == best_footprint && count < best_count)) begin
        best_footprint = footprint;
        best_count     = count;
        best           = index;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();
  localparam int unsigned MACRO_DEPTH = int'(macro_depth(MACRO));
  localparam int unsigned MACRO_WIDTH = int'(macro_width(MACRO));
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SLOTS = 2 ** ROW_WIDTH;
  localparam int unsigned WIDE_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;
  localparam int unsigned PAD_WIDTH = COLS * MACRO_WIDTH;

  // ---------------------------------------------------------------------------
  // Address split and row select
  // ---------------------------------------------------------------------------

  logic [ WIDE_ADDR_WIDTH-1:0] read_wide_addr;
  logic [ WIDE_ADDR_WIDTH-1:0] write_wide_addr;
  logic [MACRO_ADDR_WIDTH-1:0] read_macro_addr;
  logic [MACRO_ADDR_WIDTH-1:0] write_macro_addr;
  logic [       ROW_WIDTH-1:0] read_row;
  logic [       ROW_WIDTH-1:0] write_row;
  logic [       ROW_WIDTH-1:0] read_row_q;
  logic [       PAD_WIDTH-1:0] write_data_pad;
  logic [            ROWS-1:0] row_read_enable;
  logic [            ROWS-1:0] row_write_enable;
  logic [       PAD_WIDTH-1:0] row_read_data    [ROW_SLOTS];

  assign read_wide_addr   = WIDE_ADDR_WIDTH'(read_addr_i);
  assign write_wide_addr  = WIDE_ADDR_WIDTH'(write_addr_i);
  assign read_macro_addr  = read_wide_addr[MACRO_ADDR_WIDTH-1:0];
  assign write_macro_addr = write_wide_addr[MACRO_ADDR_WIDTH-1:0];
  assign read_row         = read_wide_addr[WIDE_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
  assign write_row        = write_wide_addr[WIDE_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
  assign write_data_pad   = PAD_WIDTH'(write_data_i);

  for (genvar index = 0; index < ROWS; index++) begin : g_enable
    assign row_read_enable[index]  = read_i && (read_row == ROW_WIDTH'(index));
    assign row_write_enable[index] = write_i && (write_row == ROW_WIDTH'(index));
  end

  always_ff @(posedge clk) begin
    if (read_i) begin
      read_row_q <= read_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------

  // The register file samples its read address and array on the same edge that
  // lands a write, so a read of the address being written returns old data.
  for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic                   read_enable;
      logic                   write_enable;
      logic [MACRO_WIDTH-1:0] write_data;
      logic [MACRO_WIDTH-1:0] read_data;

      assign read_enable = row_read_enable[row_index];
      assign write_enable = row_write_enable[row_index];
      assign write_data = write_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_read_data[row_index][col*MACRO_WIDTH+:MACRO_WIDTH] = read_data;

      case (MACRO)
        0: begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_macro_addr),
            .rdata_out(read_data),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_macro_addr),
            .wdata_in (write_data),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        1: begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_macro_addr),
            .rdata_out(read_data),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_macro_addr),
            .wdata_in (write_data),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        default:
        begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_macro_addr),
            .rdata_out(read_data),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_macro_addr),
            .wdata_in (write_data),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // Unused slots of the row mux read zero
  for (genvar index = ROWS; index < ROW_SLOTS; index++) begin : g_spare
    assign row_read_data[index] = '0;
  end

  logic [PAD_WIDTH-1:0] read_data_pad;

  assign read_data_pad = row_read_data[read_row_q];
  assign read_data_o   = read_data_pad[WIDTH-1:0];

  if (PAD_WIDTH > WIDTH) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^read_data_pad[PAD_WIDTH-1:WIDTH];
  end

endmodule
