// =============================================================================
// hep_fifo.sv : synchronous valid/ready FIFO, flop or RAM storage
// =============================================================================

module hep_fifo #(
  parameter  int unsigned WIDTH       = 32,
  parameter  int unsigned DEPTH       = 4,
  parameter  bit          USE_RAM     = 1'b0,
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,

  // Synchronous clear: both ports closed while high, empty in the next cycle.
  // It reaches push_ready_o through one gate, so it must come from a flop.
  input logic clear_i = 1'b0,

  input  logic             push_valid_i,
  output logic             push_ready_o,
  input  logic [WIDTH-1:0] push_data_i,

  output logic             pop_valid_o,
  input  logic             pop_ready_i,
  output logic [WIDTH-1:0] pop_data_o,

  output logic [COUNT_WIDTH-1:0] count_o
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------

  logic                   push;
  logic                   pop;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [COUNT_WIDTH-1:0] count_next;
  logic                   ready_q;

  // The ready leaves a flop, not rst_n, because rst_n arrives with an input's
  // budget and a path from it to a unit's ready output misses the clock. The
  // flop is low in reset and in the first cycle after it, so pushes are taken
  // from the second cycle after reset.
  assign push_ready_o = ready_q && !clear_i;
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  always_comb begin
    count_next = count_q;
    if (clear_i) begin
      count_next = '0;
    end else if (push != pop) begin
      count_next = push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      count_q <= count_next;
      ready_q <= (count_next != COUNT_WIDTH'(DEPTH));
    end
  end

  assign count_o = count_q;

  function automatic logic [ADDR_WIDTH-1:0] next_addr(logic [ADDR_WIDTH-1:0] addr);
    return (addr == ADDR_WIDTH'(DEPTH - 1)) ? '0 : addr + 1'b1;
  endfunction

  // The pointers wrap at DEPTH - 1, so this returns its argument. It tells
  // synthesis so where DEPTH is not a power of two, and folds away where it is.
  function automatic logic [ADDR_WIDTH-1:0] in_range(logic [ADDR_WIDTH-1:0] addr);
    return ({1'b0, addr} < (ADDR_WIDTH + 1)'(DEPTH)) ? addr : '0;
  endfunction

  // Pointers, for the bound checker
  logic [ADDR_WIDTH-1:0] write_addr;
  logic [ADDR_WIDTH-1:0] read_addr;

  if (!USE_RAM) begin : g_flop

    // -------------------------------------------------------------------------
    // Flop storage
    // -------------------------------------------------------------------------

    logic [     WIDTH-1:0] storage_q    [DEPTH];
    logic [ADDR_WIDTH-1:0] write_addr_q;
    logic [ADDR_WIDTH-1:0] read_addr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_addr_q <= '0;
      end else if (clear_i) begin
        write_addr_q <= '0;
      end else if (push) begin
        write_addr_q <= next_addr(write_addr_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_addr_q <= '0;
      end else if (clear_i) begin
        read_addr_q <= '0;
      end else if (pop) begin
        read_addr_q <= next_addr(read_addr_q);
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        storage_q[write_addr_q] <= push_data_i;
      end
    end

    assign pop_valid_o = !clear_i && (count_q != '0);
    assign pop_data_o  = storage_q[in_range(read_addr_q)];
    assign write_addr  = write_addr_q;
    assign read_addr   = read_addr_q;

  end else begin : g_ram

    // -------------------------------------------------------------------------
    // RAM storage
    // -------------------------------------------------------------------------

    // Entries leave the RAM into a three-entry output buffer. Three entries
    // keep one pop per cycle with no path from pop_ready_i to the RAM read.
    localparam int unsigned OUT_DEPTH = 3;

    logic [ ADDR_WIDTH-1:0] write_addr_q;
    logic [ ADDR_WIDTH-1:0] read_addr_q;
    logic [COUNT_WIDTH-1:0] ram_count_q;
    logic                   read_pending_q;
    logic                   ram_write;
    logic                   ram_read;
    logic                   bypass;
    logic                   out_room;
    logic [      WIDTH-1:0] ram_read_data;

    logic [      WIDTH-1:0] out_data_q     [OUT_DEPTH];
    logic [            1:0] out_head_q;
    logic [            1:0] out_tail_q;
    logic [            1:0] out_count_q;
    logic [            1:0] out_count_next;
    logic [            1:0] out_tail_next;
    logic [            1:0] bypass_slot;

    function automatic logic [1:0] next_slot(logic [1:0] slot);
      return (slot == 2'(OUT_DEPTH - 1)) ? 2'd0 : slot + 2'd1;
    endfunction

    // A slot is free for a read or a bypass when neither the buffer nor a read
    // in flight fills it. A pop in the same cycle is not counted, to keep
    // pop_ready_i away from the RAM read.
    assign out_room  = ({1'b0, out_count_q} + {2'b00, read_pending_q}) < 3'(OUT_DEPTH);

    // A push goes straight into the output buffer when nothing older is in the
    // RAM, even beside the last RAM read landing in the same cycle. Through the
    // RAM it would leave the buffer one entry short and drop pop_valid_o for a
    // cycle in the middle of a stream.
    assign bypass    = push && (ram_count_q == '0) && out_room;
    assign ram_write = push && !bypass;
    assign ram_read  = (ram_count_q != '0) && out_room;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_addr_q <= '0;
      end else if (clear_i) begin
        write_addr_q <= '0;
      end else if (ram_write) begin
        write_addr_q <= next_addr(write_addr_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_addr_q <= '0;
      end else if (clear_i) begin
        read_addr_q <= '0;
      end else if (ram_read) begin
        read_addr_q <= next_addr(read_addr_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q <= '0;
      end else if (clear_i) begin
        ram_count_q <= '0;
      end else if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending_q <= 1'b0;
      end else begin
        read_pending_q <= ram_read && !clear_i;
      end
    end

    hep_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_ram (
      .clk         (clk),
      .read_i      (ram_read),
      .read_addr_i (in_range(read_addr_q)),
      .read_data_o (ram_read_data),
      .write_i     (ram_write),
      .write_addr_i(write_addr_q),
      .write_data_i(push_data_i)
    );

    // -------------------------------------------------------------------------
    // Output buffer
    // -------------------------------------------------------------------------

    // RAM data lands at the tail, and a bypass behind it
    assign bypass_slot = read_pending_q ? next_slot(out_tail_q) : out_tail_q;

    always_comb begin
      out_tail_next = out_tail_q;
      if (read_pending_q) begin
        out_tail_next = next_slot(out_tail_next);
      end
      if (bypass) begin
        out_tail_next = next_slot(out_tail_next);
      end
    end

    assign out_count_next = out_count_q + 2'(read_pending_q) + 2'(bypass) - 2'(pop);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_tail_q <= '0;
      end else if (clear_i) begin
        out_tail_q <= '0;
      end else if (read_pending_q || bypass) begin
        out_tail_q <= out_tail_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_head_q <= '0;
      end else if (clear_i) begin
        out_head_q <= '0;
      end else if (pop) begin
        out_head_q <= next_slot(out_head_q);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_count_q <= '0;
      end else if (clear_i) begin
        out_count_q <= '0;
      end else if (read_pending_q || bypass || pop) begin
        out_count_q <= out_count_next;
      end
    end

    always_ff @(posedge clk) begin
      for (int slot = 0; slot < OUT_DEPTH; slot++) begin
        if (read_pending_q && (out_tail_q == 2'(slot))) begin
          out_data_q[slot] <= ram_read_data;
        end else if (bypass && (bypass_slot == 2'(slot))) begin
          out_data_q[slot] <= push_data_i;
        end
      end
    end

    assign pop_valid_o = !clear_i && (out_count_q != '0);
    assign write_addr  = write_addr_q;
    assign read_addr   = read_addr_q;

    always_comb begin
      case (out_head_q)
        2'd1:    pop_data_o = out_data_q[1];
        2'd2:    pop_data_o = out_data_q[2];
        default: pop_data_o = out_data_q[0];
      endcase
    end

  end

endmodule
