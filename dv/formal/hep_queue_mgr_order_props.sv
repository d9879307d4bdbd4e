// =============================================================================
// hep_queue_mgr_order_props.sv : writeback order and progress
// =============================================================================

module hep_queue_mgr_order_props
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter int BOUND         = 4095,
  parameter bit WATCH_ALL     = 1'b1,
  parameter bit CHECK_REQUEST = 1'b1,
  parameter bit CHECK_COMMIT  = 1'b1,
  parameter bit CHECK_BOUND   = 1'b1,
  parameter bit CHECK_SEND    = 1'b1,
  parameter bit CHECK_XREQ    = 1'b1,
  parameter bit CHECK_BLOCK   = 1'b1,
  parameter int SEND_BOUND    = 4095,
  parameter int XREQ_BOUND    = 4095
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       clear_all,
  input logic    [    NUM_FUNC-1:0] quiesce_req,
  input logic    [    NUM_FUNC-1:0] bus_master,
  input logic                       record_taken,
  input logic    [ WB_RECORD_W-1:0] record_id,
  input logic                       load_valid,
  input wb_rec_t                    load,
  input logic                       fault_valid,
  input logic    [ WB_RECORD_W-1:0] fault_record,
  input logic                       request_valid,
  input logic                       request_ready,
  input logic    [ WB_RECORD_W-1:0] request_record,
  input logic    [      FUNC_W-1:0] request_func,
  input logic    [BYTE_COUNT_W-1:0] request_bytes,
  input logic                       commit_valid,
  input commit_t                    commit,
  input logic                       commit_take,
  input logic    [  WB_RECORDS-1:0] xreq_request,
  input logic                       xreq_start,
  input logic    [ WB_RECORD_W-1:0] xreq_record,
  input logic    [  WB_RECORDS-1:0] send_request,
  input logic                       send_start,
  input logic    [ WB_RECORD_W-1:0] send_record,
  input logic    [ WB_RECORD_W-1:0] watch_record_i
);

  localparam int TRACKED = WATCH_ALL ? WB_RECORDS : 1;
  localparam int AGE_W = $clog2(BOUND + 2);
  localparam int SEND_AGE_W = $clog2(SEND_BOUND + 2);
  localparam int XREQ_AGE_W = $clog2(XREQ_BOUND + 2);
  localparam int TURN_W = $clog2(WB_RECORDS + 1);

  logic [2**FUNC_W-1:0] quiesce_padded;

  assign quiesce_padded = (2 ** FUNC_W)'(quiesce_req);

  logic [2**FUNC_W-1:0] bus_master_padded;

  assign bus_master_padded = (2 ** FUNC_W)'(bus_master);

  // ===========================================================================
  // Bus Master Enable
  // ===========================================================================
  // A write request is newly presented only if its function had Bus Master
  // Enable two cycles earlier at this unit's input. With the input one cycle
  // behind cfg_func_ctrl, no writeback of a function is newly presented from
  // the third cycle after its Bus Master Enable falls.

  if (CHECK_BLOCK) begin : g_block
    logic [2**FUNC_W-1:0] bus_master_q[2];
    logic                 request_held_q;
    logic [          1:0] history_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bus_master_q[0] <= '0;
        bus_master_q[1] <= '0;
        request_held_q  <= 1'b0;
        history_q       <= '0;
      end else begin
        bus_master_q[0] <= bus_master_padded;
        bus_master_q[1] <= bus_master_q[0];
        request_held_q  <= request_valid && !request_ready;
        if (history_q != 2'd2) history_q <= history_q + 2'd1;
      end
    end

    p_request_bus_master :
    assert property (@(posedge clk) !rst_n || !request_valid || request_held_q
      || history_q != 2'd2 || bus_master_q[1][request_func]);
  end

  // ===========================================================================
  // Tracked records
  // ===========================================================================
  // Each tracked record follows one occupancy from the take by the ring stage
  // to the take of its commit. A record is live from its load until egress
  // accepts its write. A quiesce of its function, a clear Bus Master Enable
  // or a failed translation ends the live time, because the record is then
  // dropped or committed with an error by design.

  for (genvar t = 0; t < TRACKED; t++) begin : g_track
    logic [WB_RECORD_W-1:0] id;
    logic                   take;
    logic                   fill;
    logic                   accept;
    logic                   retire;
    logic                   loaded_q;
    logic                   accepted_q;
    logic                   live_q;
    logic [     RING_W-1:0] ring_q;
    logic [     FUNC_W-1:0] func_q;
    logic [            3:0] count_q;
    logic [      AGE_W-1:0] age_q;

    assign id     = WATCH_ALL ? WB_RECORD_W'(t) : watch_record_i;
    assign take   = record_taken && record_id == id;
    assign fill   = load_valid && load.record == id;
    assign accept = request_valid && request_ready && request_record == id;
    assign retire = commit_valid && commit_take && commit.record == id;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loaded_q   <= 1'b0;
        accepted_q <= 1'b0;
        live_q     <= 1'b0;
        ring_q     <= '0;
        func_q     <= '0;
        count_q    <= '0;
        age_q      <= '0;
      end else if (clear_all) begin
        loaded_q   <= 1'b0;
        accepted_q <= 1'b0;
        live_q     <= 1'b0;
        age_q      <= '0;
      end else begin
        if (take || accept) loaded_q <= 1'b0;
        else if (fill) loaded_q <= 1'b1;

        if (accept) accepted_q <= 1'b1;
        else if (retire) accepted_q <= 1'b0;

        if (take || accept || (fault_valid && fault_record == id)) begin
          live_q <= 1'b0;
        end else if (fill) begin
          // A record released without a write is not awaited
          live_q <= !quiesce_padded[load.func] && bus_master_padded[load.func] && !load.unwritten;
        end else if (quiesce_padded[func_q] || !bus_master_padded[func_q]) begin
          live_q <= 1'b0;
        end

        if (fill) begin
          ring_q  <= load.ring;
          func_q  <= load.func;
          count_q <= load.count;
        end

        if (!live_q) age_q <= '0;
        else if (age_q != '1) age_q <= age_q + 1'b1;
      end
    end

    // =========================================================================
    // Properties
    // =========================================================================

    if (CHECK_REQUEST) begin : g_request
      p_request_loaded :
      assert property (@(posedge clk) !rst_n || !request_valid || request_record != id || loaded_q);

      p_request_count :
      assert property (@(posedge clk) !rst_n || !request_valid || request_record != id
        || request_bytes == BYTE_COUNT_W'({count_q, 4'd0}));
    end

    if (CHECK_COMMIT) begin : g_commit
      p_commit_accepted :
      assert property (@(posedge clk) !rst_n || !commit_valid || commit.record != id
        || commit.error || accepted_q);

      p_commit_exact :
      assert property (@(posedge clk) !rst_n || !commit_valid || commit.record != id
        || commit.error || (commit.ring == ring_q && commit.count == count_q));
    end

    if (CHECK_BOUND) begin : g_bound
      p_writeback_bound :
      assert property (@(posedge clk) !rst_n || !live_q || age_q < AGE_W'(BOUND));
    end

    // =========================================================================
    // Picks
    // =========================================================================
    // A record waits from the first cycle in which it asks for a pick until
    // it is picked. It keeps asking for one cycle after the write pick and
    // until its translation request is sent.

    if (CHECK_SEND) begin : g_send
      logic                  own_start;
      logic                  other_start;
      logic                  waiting;
      logic                  started_q;
      logic [SEND_AGE_W-1:0] age_q;
      logic [    TURN_W-1:0] turns_q;

      assign own_start   = send_start && send_record == id;
      assign other_start = send_start && send_record != id;
      assign waiting     = send_request[id] && !started_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          started_q <= 1'b0;
          age_q     <= '0;
          turns_q   <= '0;
        end else begin
          if (clear_all || !send_request[id]) started_q <= 1'b0;
          else if (own_start) started_q <= 1'b1;

          if (clear_all || !waiting || own_start) begin
            age_q   <= '0;
            turns_q <= '0;
          end else begin
            if (age_q != '1) age_q <= age_q + 1'b1;
            if (other_start && turns_q != '1) turns_q <= turns_q + 1'b1;
          end
        end
      end

      p_send_turn :
      assert property (@(posedge clk) !rst_n || !waiting || !other_start
        || turns_q < TURN_W'(WB_RECORDS - 1));

      p_send_bound :
      assert property (@(posedge clk) !rst_n || !waiting || age_q <= SEND_AGE_W'(SEND_BOUND));
    end

    if (CHECK_XREQ) begin : g_xreq
      logic                  own_start;
      logic                  other_start;
      logic                  waiting;
      logic                  started_q;
      logic [XREQ_AGE_W-1:0] age_q;
      logic [    TURN_W-1:0] turns_q;

      assign own_start   = xreq_start && xreq_record == id;
      assign other_start = xreq_start && xreq_record != id;
      assign waiting     = xreq_request[id] && !started_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          started_q <= 1'b0;
          age_q     <= '0;
          turns_q   <= '0;
        end else begin
          if (clear_all || !xreq_request[id]) started_q <= 1'b0;
          else if (own_start) started_q <= 1'b1;

          if (clear_all || !waiting || own_start) begin
            age_q   <= '0;
            turns_q <= '0;
          end else begin
            if (age_q != '1) age_q <= age_q + 1'b1;
            if (other_start && turns_q != '1) turns_q <= turns_q + 1'b1;
          end
        end
      end

      p_xreq_turn :
      assert property (@(posedge clk) !rst_n || !waiting || !other_start
        || turns_q < TURN_W'(WB_RECORDS - 1));

      p_xreq_bound :
      assert property (@(posedge clk) !rst_n || !waiting || age_q <= XREQ_AGE_W'(XREQ_BOUND));
    end
  end

endmodule
