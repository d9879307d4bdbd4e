// =============================================================================
// hep_ram_sp_asap7.sv : single-port RAM tiled from ASAP7 fakeram macros
// =============================================================================

module hep_ram_sp_asap7 #(
  parameter  int unsigned DEPTH      = 2048,
  parameter  int unsigned WIDTH      = 39,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk,
  input  logic                  req_i,
  input  logic                  write_i,
  input  logic [ADDR_WIDTH-1:0] addr_i,
  input  logic [     WIDTH-1:0] write_data_i,
  output logic [     WIDTH-1:0] read_data_o
);

  // ---------------------------------------------------------------------------
  // Macro table
  // ---------------------------------------------------------------------------

  // Footprints are the LEF outlines grown by the 2 um placement halo, in
  // thousandths of a square micron.
  localparam int unsigned MACRO_COUNT = 15;

  function automatic longint unsigned macro_depth(int unsigned index);
    case (index)
      0:       return 2048;  // fakeram7_2048x39
      1:       return 256;  // fakeram7_256x256
      2:       return 256;  // fakeram7_256x34
      3:       return 256;  // fakeram7_256x32
      4:       return 128;  // fakeram7_128x64
      5:       return 64;  // fakeram7_64x256
      6:       return 64;  // fakeram7_64x28
      7:       return 64;  // fakeram7_64x25
      8:       return 64;  // fakeram7_64x21
      9:       return 512;  // fakeram_512x8
      10:      return 256;  // fakeram_256x128
      11:      return 256;  // fakeram_256x64
      12:      return 64;  // fakeram_64x22
      13:      return 64;  // fakeram_64x20
      14:      return 32;  // fakeram_32x46
      default: return 1;
    endcase
  endfunction

  function automatic longint unsigned macro_width(int unsigned index);
    case (index)
      0:       return 39;
      1:       return 256;
      2:       return 34;
      3:       return 32;
      4:       return 64;
      5:       return 256;
      6:       return 28;
      7:       return 25;
      8:       return 21;
      9:       return 8;
      10:      return 128;
      11:      return 64;
      12:      return 22;
      13:      return 20;
      14:      return 46;
      default: return 1;
    endcase
  endfunction

  function automatic longint unsigned macro_footprint(int unsigned index);
    case (index)
      0:       return 4150698;
      1:       return 3278000;
      2:       return 594780;
      3:       return 568560;
      4:       return 530432;
      5:       return 1892300;
      6:       return 186300;
      7:       return 171100;
      8:       return 144552;
      9:       return 376280;
      10:      return 1823360;
      11:      return 953120;
      12:      return 150328;
      13:      return 141664;
      14:      return 153216;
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

  logic [ WIDE_ADDR_WIDTH-1:0] wide_addr;
  logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
  logic [       ROW_WIDTH-1:0] row;
  logic [       ROW_WIDTH-1:0] read_row_q;
  logic [       PAD_WIDTH-1:0] write_data_pad;
  logic [            ROWS-1:0] row_enable;
  logic [       PAD_WIDTH-1:0] row_read_data  [ROW_SLOTS];

  assign wide_addr      = WIDE_ADDR_WIDTH'(addr_i);
  assign macro_addr     = wide_addr[MACRO_ADDR_WIDTH-1:0];
  assign row            = wide_addr[WIDE_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
  assign write_data_pad = PAD_WIDTH'(write_data_i);

  for (genvar index = 0; index < ROWS; index++) begin : g_enable
    assign row_enable[index] = req_i && (row == ROW_WIDTH'(index));
  end

  always_ff @(posedge clk) begin
    if (req_i && !write_i) begin
      read_row_q <= row;
    end
  end

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------

  for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic                   enable;
      logic [MACRO_WIDTH-1:0] write_data;
      logic [MACRO_WIDTH-1:0] read_data;

      assign enable = row_enable[row_index];
      assign write_data = write_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_read_data[row_index][col*MACRO_WIDTH+:MACRO_WIDTH] = read_data;

      case (MACRO)
        0: begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        1: begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        2: begin : g_256x34
          fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        3: begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        4: begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        5: begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        6: begin : g_64x28
          fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        7: begin : g_64x25
          fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        8: begin : g_64x21
          fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        9: begin : g_512x8
          fakeram_512x8 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        10: begin : g_256x128
          fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        11: begin : g_256x64
          fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        12: begin : g_64x22
          fakeram_64x22 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        13: begin : g_64x20
          fakeram_64x20 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
          );
        end
        default:
        begin : g_32x46
          fakeram_32x46 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (write_data),
            .rd_out (read_data)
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
