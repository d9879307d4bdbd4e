// =============================================================================
// hep_port_deliver.sv : delivered frames queued per function
// =============================================================================

module hep_port_deliver
  import hep_pkg::*;
#(
  parameter int BLOCKS = PKT_BLOCKS,
  parameter int FUNCS  = NUM_FUNC
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     push_valid,
  input  rx_frame_t                push_frame,
  output logic                     push_ready,
  // Functions past FUNCS never have a list, so their readies are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic      [NUM_FUNC-1:0] dmarx_port_func_ready,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                     port_dmarx_frame_valid,
  output rx_frame_t                port_dmarx_frame,
  input  logic                     dmarx_port_frame_ready
);

  localparam int ENTRY_W = LOCAL_QUEUE_W + FRAME_LEN_W;
  localparam int FUNC_SPAN = 1 << FUNC_W;
  localparam int SLOT_W = $clog2(BLOCKS);
  localparam int PICK_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;

  typedef enum logic [1:0] {
    OFFER_IDLE  = 2'd0,
    OFFER_READ  = 2'd1,
    OFFER_VALID = 2'd2
  } offer_state_e;

  // ===========================================================================
  // Lists per function
  // ===========================================================================

  // A queued frame is named by its first block, which it holds until RX DMA
  // releases it, so the block index addresses both its entry and its link.
  logic         [PKT_BLOCK_W-1:0] head_q          [    FUNCS];
  logic         [PKT_BLOCK_W-1:0] tail_q          [    FUNCS];
  logic         [      FUNCS-1:0] pending_q;
  logic         [PKT_BLOCK_W-1:0] link_q          [   BLOCKS];

  offer_state_e                   state_q;
  logic         [     FUNC_W-1:0] offer_func_q;
  logic         [PKT_BLOCK_W-1:0] offer_block_q;
  logic                           pop;
  logic         [PKT_BLOCK_W-1:0] pop_next;
  logic                           push;

  // Views padded to the whole function index range
  logic         [  FUNC_SPAN-1:0] pending_view;
  logic         [  FUNC_SPAN-1:0] func_ready_view;
  logic         [PKT_BLOCK_W-1:0] head_view       [FUNC_SPAN];
  logic         [PKT_BLOCK_W-1:0] tail_view       [FUNC_SPAN];

  assign pending_view    = {{(FUNC_SPAN - FUNCS) {1'b0}}, pending_q};
  assign func_ready_view = {{(FUNC_SPAN - FUNCS) {1'b0}}, dmarx_port_func_ready[FUNCS-1:0]};

  for (genvar f = 0; f < FUNC_SPAN; f++) begin : g_view
    if (f < FUNCS) begin : g_real
      assign head_view[f] = head_q[f];
      assign tail_view[f] = tail_q[f];
    end else begin : g_pad
      assign head_view[f] = '0;
      assign tail_view[f] = '0;
    end
  end

  assign push_ready = rst_n;
  assign push       = push_valid && push_ready;
  assign pop        = (state_q == OFFER_VALID) && dmarx_port_frame_ready;
  assign pop_next   = link_q[offer_block_q[SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (push && pending_view[push_frame.func]) begin
      link_q[tail_view[push_frame.func][SLOT_W-1:0]] <= push_frame.block;
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_list
    logic push_here;
    logic pop_here;
    logic single;

    assign push_here = push && (push_frame.func == FUNC_W'(f));
    assign pop_here  = pop && (offer_func_q == FUNC_W'(f));
    assign single    = (head_q[f] == tail_q[f]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[f] <= 1'b0;
      end else if (push_here) begin
        pending_q[f] <= 1'b1;
      end else if (pop_here && single) begin
        pending_q[f] <= 1'b0;
      end
    end

    // A push into a list that the same cycle empties starts it afresh
    always_ff @(posedge clk) begin
      if (push_here && (!pending_q[f] || (pop_here && single))) begin
        head_q[f] <= push_frame.block;
      end else if (pop_here && !single) begin
        head_q[f] <= pop_next;
      end
      if (push_here) begin
        tail_q[f] <= push_frame.block;
      end
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic               entry_read;
  logic [ENTRY_W-1:0] entry_read_data;
  logic               select_valid;
  logic [ FUNC_W-1:0] select_func;
  logic               select;
  logic               withdraw;

  hep_ram_1r1w #(
    .DEPTH(BLOCKS),
    .WIDTH(ENTRY_W)
  ) u_entries (
    .clk         (clk),
    .read_i      (entry_read),
    .read_addr_i (head_view[select_func][SLOT_W-1:0]),
    .read_data_o (entry_read_data),
    .write_i     (push),
    .write_addr_i(push_frame.block[SLOT_W-1:0]),
    .write_data_i({push_frame.queue, push_frame.length})
  );

  // ===========================================================================
  // Offer to RX DMA
  // ===========================================================================

  // One function's head frame is offered at a time, picked round robin among
  // the functions that RX DMA can take. The offer is withdrawn when RX DMA
  // stops taking its function, so a function at its context cap never holds
  // up the others.

  // The pick takes RX DMA's view a cycle later still, because the view
  // arrives late and the pick drives the entry RAM's address. An offer that
  // this makes stale is withdrawn on the current view.
  logic [ FUNCS-1:0] func_ready_q;
  logic [PICK_W-1:0] pick_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_ready_q <= '0;
    end else begin
      func_ready_q <= dmarx_port_func_ready[FUNCS-1:0];
    end
  end

  hep_rr_arbiter #(
    .COUNT(FUNCS)
  ) u_pick (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (pending_q & func_ready_q),
    .advance    (select),
    .grant_valid(select_valid),
    .grant_index(pick_index)
  );

  assign select_func = FUNC_W'(pick_index);

  assign select = (state_q == OFFER_IDLE) && select_valid;
  assign entry_read = select;
  assign withdraw   = (state_q == OFFER_VALID) && !dmarx_port_frame_ready &&
      !func_ready_view[offer_func_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= OFFER_IDLE;
    end else begin
      case (state_q)
        OFFER_IDLE: if (select) state_q <= OFFER_READ;
        OFFER_READ: state_q <= OFFER_VALID;
        default:    if (pop || withdraw) state_q <= OFFER_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      offer_func_q  <= select_func;
      offer_block_q <= head_view[select_func];
    end
  end

  logic [LOCAL_QUEUE_W-1:0] offer_queue_q;
  logic [  FRAME_LEN_W-1:0] offer_length_q;

  always_ff @(posedge clk) begin
    if (state_q == OFFER_READ) begin
      {offer_queue_q, offer_length_q} <= entry_read_data;
    end
  end

  assign port_dmarx_frame_valid  = (state_q == OFFER_VALID);
  assign port_dmarx_frame.func   = offer_func_q;
  assign port_dmarx_frame.queue  = offer_queue_q;
  assign port_dmarx_frame.block  = offer_block_q;
  assign port_dmarx_frame.length = offer_length_q;

endmodule
