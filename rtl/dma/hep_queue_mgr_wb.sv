// =============================================================================
// hep_queue_mgr_wb.sv : descriptor writeback records and write requests
// =============================================================================

module hep_queue_mgr_wb
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                clear_all,
  input logic [NUM_FUNC-1:0] quiesce_req,
  input logic [NUM_FUNC-1:0] bus_master,

  // Records
  output logic                                  record_avail,
  output logic    [            WB_RECORD_W-1:0] record_id,
  input  logic                                  record_take,
  input  logic                                  record_release,
  input  logic    [            WB_RECORD_W-1:0] record_release_id,
  input  logic                                  wb_drop_valid,
  input  logic    [            WB_RECORD_W-1:0] wb_drop_record,
  input  logic                                  wb_rec_valid,
  input  wb_rec_t                               wb_rec,
  input  logic    [DESC_BATCH*DESC_BYTES*8-1:0] wb_payload,

  // Translation
  output logic         xlate_req_valid,
  output xlate_req_t   xlate_req,
  input  logic         xlate_req_ready,
  input  logic         xlate_rsp_valid,
  input  xlate_rsp_t   xlate_rsp,
  output logic         unpin_valid,
  output pin_release_t unpin,
  input  logic         unpin_take,

  // Egress
  output logic         mwr_valid,
  output egress_req_t  mwr,
  input  logic         mwr_ready,
  output logic         mwr_data_valid,
  output egress_data_t mwr_data,
  input  logic         mwr_data_ready,

  // Commit to the ring stage
  output logic    commit_valid,
  output commit_t commit,
  input  logic    commit_take,
  output logic    commit_empty,

  output logic [NUM_FUNC-1:0] func_busy
);

  typedef enum logic [2:0] {
    W_FREE     = 3'd0,
    W_RESERVED = 3'd1,
    W_XREQ     = 3'd2,
    W_XWAIT    = 3'd3,
    W_READY    = 3'd4,
    W_SEND     = 3'd5,
    W_COMMIT   = 3'd6
  } record_state_e;

  localparam int PAYLOAD_W = DESC_BATCH * DESC_BYTES * 8;

  // ===========================================================================
  // Record table
  // ===========================================================================

  record_state_e                  state_q        [WB_RECORDS];
  logic          [    RING_W-1:0] ring_q         [WB_RECORDS];
  logic          [    FUNC_W-1:0] func_q         [WB_RECORDS];
  logic          [           3:0] count_q        [WB_RECORDS];
  logic          [           3:0] delivered_q    [WB_RECORDS];
  counter_e                       outcome_q      [WB_RECORDS];
  logic          [   CHUNK_W-1:0] chunk_q        [WB_RECORDS];
  logic          [    ADDR_W-1:0] addr_q         [WB_RECORDS];
  pin_handle_t                    handle_q       [WB_RECORDS];
  logic          [WB_RECORDS-1:0] pinned_q;
  logic          [WB_RECORDS-1:0] unpin_q;
  logic          [WB_RECORDS-1:0] fault_q;

  // Quiesce requests padded to the range of a function index
  logic          [ 2**FUNC_W-1:0] quiesce_padded;

  assign quiesce_padded = (2 ** FUNC_W)'(quiesce_req);

  logic          [ 2**FUNC_W-1:0] bus_master_padded;

  assign bus_master_padded = (2 ** FUNC_W)'(bus_master);

  // A record is reserved a cycle after its take. The pick holds a taken
  // record back long enough.
  logic                   take_valid_q;
  logic [WB_RECORD_W-1:0] take_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q  <= 1'b0;
      take_record_q <= '0;
    end else begin
      take_valid_q  <= record_take && record_avail && !clear_all;
      take_record_q <= record_id;
    end
  end

  // A record is loaded a cycle after its payload is written, from registers
  logic    load_valid_q;
  wb_rec_t load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= wb_rec_valid && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_rec_valid) load_q <= wb_rec;
  end

  // Each record keeps its function's quiesce request and Bus Master Enable
  // in registers of its own, taken from the function it is loaded with.
  logic [WB_RECORDS-1:0] stop_q;
  logic [WB_RECORDS-1:0] block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q  <= '0;
      block_q <= '0;
    end else begin
      for (int k = 0; k < WB_RECORDS; k++) begin
        if (load_valid_q && load_q.record == WB_RECORD_W'(k)) begin
          stop_q[k]  <= quiesce_padded[load_q.func];
          block_q[k] <= !bus_master_padded[load_q.func];
        end else begin
          stop_q[k]  <= quiesce_padded[func_q[k]];
          block_q[k] <= !bus_master_padded[func_q[k]];
        end
      end
    end
  end

  logic [WB_RECORDS-1:0] free_map;

  always_comb begin
    for (int k = 0; k < WB_RECORDS; k++) free_map[k] = state_q[k] == W_FREE && !unpin_q[k];
  end

  hep_queue_mgr_pick #(
    .WIDTH (WB_RECORDS),
    .GROUP (4),
    .ROTATE(1'b0)
  ) u_record_pick (
    .clk       (clk),
    .rst_n     (rst_n),
    .request   (free_map),
    .take      (record_take),
    .pick_valid(record_avail),
    .pick_index(record_id)
  );

  // Payloads wait in RAM until their write request is built
  logic                   payload_read;
  logic [WB_RECORD_W-1:0] payload_read_record;
  logic [  PAYLOAD_W-1:0] payload_read_data;

  hep_ram_1r1w #(
    .DEPTH(WB_RECORDS),
    .WIDTH(PAYLOAD_W)
  ) u_payload (
    .clk         (clk),
    .read_i      (payload_read),
    .read_addr_i (payload_read_record),
    .read_data_o (payload_read_data),
    .write_i     (wb_rec_valid),
    .write_addr_i(wb_rec.record),
    .write_data_i(wb_payload)
  );

  // ===========================================================================
  // Translation
  // ===========================================================================

  logic                   xreq_found;
  logic [WB_RECORD_W-1:0] xreq_pick;
  logic                   xreq_valid_q;
  logic [WB_RECORD_W-1:0] xreq_record_q;
  logic                   xreq_sent;

  logic [ WB_RECORDS-1:0] xreq_request;
  logic                   xreq_load;

  always_comb begin
    for (int k = 0; k < WB_RECORDS; k++) xreq_request[k] = state_q[k] == W_XREQ && !stop_q[k];
  end

  // Round robin, so a record is not passed over while others reload
  hep_rr_arbiter #(
    .COUNT(WB_RECORDS)
  ) u_xreq_pick (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (xreq_request),
    .advance    (xreq_load),
    .grant_valid(xreq_found),
    .grant_index(xreq_pick)
  );

  assign xreq_sent        = xreq_valid_q && xlate_req_ready;
  assign xlate_req_valid  = xreq_valid_q;
  assign xlate_req.ctx    = XL_CTX_W'(WB_CTX_BASE) + XL_CTX_W'(xreq_record_q);
  assign xlate_req.func   = func_q[xreq_record_q];
  assign xlate_req.iova   = addr_q[xreq_record_q];
  assign xlate_req.access = ACCESS_WRITE;
  assign xlate_req.pin    = 1'b1;

  // Load as the register empties, never with the record that leaves it
  always_comb begin
    xreq_load = xreq_found && !clear_all;
    if (xreq_valid_q && !(xreq_sent && xreq_pick != xreq_record_q)) xreq_load = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xreq_valid_q  <= 1'b0;
      xreq_record_q <= '0;
    end else if (clear_all) begin
      xreq_valid_q <= 1'b0;
    end else begin
      if (xreq_sent) xreq_valid_q <= 1'b0;
      if (xreq_load) begin
        xreq_valid_q  <= 1'b1;
        xreq_record_q <= xreq_pick;
      end
    end
  end

  logic                   xrsp_mine;
  logic [WB_RECORD_W-1:0] xrsp_record;

  assign xrsp_mine   = xlate_rsp_valid && xlate_rsp.ctx >= XL_CTX_W'(WB_CTX_BASE)
                    && xlate_rsp.ctx < XL_CTX_W'(WB_CTX_BASE + WB_RECORDS);
  assign xrsp_record = WB_RECORD_W'(xlate_rsp.ctx - XL_CTX_W'(WB_CTX_BASE));

  // The translated address reaches its record a cycle after the response,
  // from a register, so that the port does not drive every record's address
  // register. The address is first read when the record's write request is
  // loaded, two cycles after the response at the earliest.
  logic [    ADDR_W-1:0] xrsp_addr_q;
  logic [WB_RECORDS-1:0] addr_write_q;

  always_ff @(posedge clk) begin
    xrsp_addr_q <= xlate_rsp.phys_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_write_q <= '0;
    end else begin
      for (int k = 0; k < WB_RECORDS; k++) begin
        addr_write_q[k] <= xrsp_mine && xrsp_record == WB_RECORD_W'(k) && xlate_rsp.status == XL_OK
                        && state_q[k] == W_XWAIT && !fault_q[k] && !clear_all;
      end
    end
  end

  // ===========================================================================
  // Write request
  // ===========================================================================

  typedef enum logic [1:0] {
    E_IDLE = 2'd0,
    E_READ = 2'd1,
    E_REQ  = 2'd2,
    E_DATA = 2'd3
  } egress_state_e;

  egress_state_e                   egress_state_q;
  logic          [WB_RECORD_W-1:0] egress_record_q;
  egress_req_t                     egress_req_q;
  commit_t                         egress_commit_q;
  logic          [  PAYLOAD_W-1:0] egress_payload_q;
  logic                            egress_beat_q;
  logic                            egress_two_beats_q;
  logic          [ WB_RECORDS-1:0] send_request;
  logic                            send_found;
  logic          [WB_RECORD_W-1:0] send_pick;
  logic                            egress_accept;
  logic                            egress_last;
  logic                            egress_refuse;

  always_comb begin
    for (int k = 0; k < WB_RECORDS; k++) begin
      send_request[k] = state_q[k] == W_READY && !stop_q[k] && !block_q[k];
    end
  end

  // Round robin, so a ready record starts after at most seven others
  hep_rr_arbiter #(
    .COUNT(WB_RECORDS)
  ) u_send_pick (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (send_request),
    .advance    (payload_read),
    .grant_valid(send_found),
    .grant_index(send_pick)
  );

  assign payload_read        = egress_state_q == E_IDLE && send_found && !clear_all;
  assign payload_read_record = send_pick;
  assign egress_accept       = mwr_valid && mwr_ready;
  assign egress_last         = egress_beat_q || !egress_two_beats_q;

  // A pick whose function has lost Bus Master Enable since is not presented
  assign egress_refuse       = block_q[egress_record_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_state_q  <= E_IDLE;
      egress_record_q <= '0;
      egress_beat_q   <= 1'b0;
    end else if (clear_all) begin
      egress_state_q <= E_IDLE;
    end else begin
      case (egress_state_q)
        E_IDLE: begin
          if (payload_read) begin
            egress_record_q <= send_pick;
            egress_state_q  <= E_READ;
          end
        end
        E_READ: egress_state_q <= egress_refuse ? E_IDLE : E_REQ;
        E_REQ: begin
          if (egress_accept) begin
            egress_beat_q  <= 1'b0;
            egress_state_q <= E_DATA;
          end
        end
        default: begin
          if (mwr_data_valid && mwr_data_ready) begin
            egress_beat_q <= 1'b1;
            if (egress_last) egress_state_q <= E_IDLE;
          end
        end
      endcase
    end
  end

  // The record may be reused once its write is accepted, so the beats keep
  // their own copy. The request and its commit entry are registered whole
  // with the payload, so that the egress port comes straight from registers
  // and the egress ready only chooses the entry that the commit queue takes.
  always_ff @(posedge clk) begin
    if (egress_state_q == E_READ) begin
      egress_payload_q          <= payload_read_data;
      egress_two_beats_q        <= count_q[egress_record_q] > 4'd4;
      egress_req_q              <= '0;
      egress_req_q.kind         <= EG_MEM_WR;
      egress_req_q.func         <= func_q[egress_record_q];
      egress_req_q.addr         <= addr_q[egress_record_q];
      egress_req_q.byte_count   <= BYTE_COUNT_W'({count_q[egress_record_q], 4'd0});
      egress_commit_q.record    <= egress_record_q;
      egress_commit_q.ring      <= ring_q[egress_record_q];
      egress_commit_q.count     <= count_q[egress_record_q];
      egress_commit_q.chunk     <= chunk_q[egress_record_q];
      egress_commit_q.error     <= 1'b0;
      egress_commit_q.func      <= func_q[egress_record_q];
      egress_commit_q.delivered <= delivered_q[egress_record_q];
      egress_commit_q.outcome   <= CNT_RX_DELIVERED;
    end
  end

  assign mwr       = egress_req_q;
  assign mwr_valid = egress_state_q == E_REQ;
  assign mwr_data_valid = egress_state_q == E_DATA;
  assign mwr_data.data  = egress_beat_q ? egress_payload_q[PAYLOAD_W-1:DATA_W]
                                        : egress_payload_q[DATA_W-1:0];
  assign mwr_data.last = egress_last;

  // ===========================================================================
  // Commit queue
  // ===========================================================================
  // A record is committed once its write is accepted, or with an error after
  // a translation fault. The queue holds one entry per record.

  localparam int COMMIT_COUNT_W = $clog2(WB_RECORDS + 1);

  logic    [COMMIT_COUNT_W-1:0] commit_count;
  logic                         commit_push;
  logic                         commit_push_ready;
  commit_t                      commit_new;
  logic                         fault_found;
  logic    [   WB_RECORD_W-1:0] fault_pick;

  always_comb begin
    fault_found = 1'b0;
    fault_pick  = '0;
    for (int k = WB_RECORDS - 1; k >= 0; k--) begin
      if (state_q[k] == W_XWAIT && fault_q[k]) begin
        fault_found = 1'b1;
        fault_pick  = WB_RECORD_W'(k);
      end
    end
  end

  logic    egress_commit;
  commit_t fault_commit;

  assign egress_commit = egress_state_q == E_REQ && egress_accept;

  always_comb begin
    fault_commit.record    = fault_pick;
    fault_commit.ring      = ring_q[fault_pick];
    fault_commit.count     = count_q[fault_pick];
    fault_commit.chunk     = chunk_q[fault_pick];
    fault_commit.error     = 1'b1;
    fault_commit.func      = func_q[fault_pick];
    fault_commit.delivered = delivered_q[fault_pick];
    fault_commit.outcome   = outcome_q[fault_pick];
  end

  assign commit_push = egress_commit || fault_found;
  assign commit_new  = egress_commit ? egress_commit_q : fault_commit;

  hep_fifo #(
    .WIDTH($bits(commit_t)),
    .DEPTH(WB_RECORDS)
  ) u_commit_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_all),
    .push_valid_i(commit_push),
    .push_ready_o(commit_push_ready),
    .push_data_i (commit_new),
    .pop_valid_o (commit_valid),
    .pop_ready_i (commit_take),
    .pop_data_o  (commit),
    .count_o     (commit_count)
  );

  assign commit_empty = commit_count == '0;

  // ===========================================================================
  // Pin releases
  // ===========================================================================

  logic                   unpin_found;
  logic [WB_RECORD_W-1:0] unpin_pick;

  always_comb begin
    unpin_found = 1'b0;
    unpin_pick  = '0;
    for (int k = WB_RECORDS - 1; k >= 0; k--) begin
      if (unpin_q[k]) begin
        unpin_found = 1'b1;
        unpin_pick  = WB_RECORD_W'(k);
      end
    end
  end

  assign unpin_valid  = unpin_found;
  assign unpin.ctx    = XL_CTX_W'(WB_CTX_BASE) + XL_CTX_W'(unpin_pick);
  assign unpin.handle = handle_q[unpin_pick];

  // ===========================================================================
  // Record state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pinned_q <= '0;
      unpin_q  <= '0;
      fault_q  <= '0;
      for (int k = 0; k < WB_RECORDS; k++) begin
        state_q[k] <= W_FREE;
        func_q[k]  <= '0;
      end
    end else if (clear_all) begin
      pinned_q <= '0;
      unpin_q  <= '0;
      fault_q  <= '0;
      for (int k = 0; k < WB_RECORDS; k++) state_q[k] <= W_FREE;
    end else begin
      if (unpin_valid && unpin_take) unpin_q[unpin_pick] <= 1'b0;

      for (int k = 0; k < WB_RECORDS; k++) begin
        logic stop;
        stop = stop_q[k];
        case (state_q[k])
          W_FREE: begin
            if (take_valid_q && take_record_q == WB_RECORD_W'(k)) begin
              state_q[k]  <= W_RESERVED;
              pinned_q[k] <= 1'b0;
              fault_q[k]  <= 1'b0;
            end
          end
          W_RESERVED: begin
            if ((record_release && record_release_id == WB_RECORD_W'(k))
                || (wb_drop_valid && wb_drop_record == WB_RECORD_W'(k))) begin
              state_q[k] <= W_FREE;
            end else if (load_valid_q && load_q.record == WB_RECORD_W'(k)) begin
              if (load_q.unwritten) begin
                // Released without a translation or a write, as a failed one
                fault_q[k] <= 1'b1;
                state_q[k] <= W_XWAIT;
              end else begin
                state_q[k] <= (load_q.func != FUNC_W'(PF_FUNC)) ? W_XREQ : W_READY;
              end
            end
          end
          W_XREQ: begin
            if (xreq_sent && xreq_record_q == WB_RECORD_W'(k)) begin
              state_q[k] <= W_XWAIT;
            end else if (stop && !(xreq_valid_q && xreq_record_q == WB_RECORD_W'(k))) begin
              state_q[k] <= W_FREE;
            end
          end
          W_XWAIT: begin
            if (fault_q[k]) begin
              if (commit_push && !egress_commit && fault_pick == WB_RECORD_W'(k)) begin
                state_q[k] <= W_COMMIT;
              end
            end else if (xrsp_mine && xrsp_record == WB_RECORD_W'(k)) begin
              if (xlate_rsp.status == XL_OK) begin
                if (stop) begin
                  unpin_q[k] <= 1'b1;
                  state_q[k] <= W_FREE;
                end else begin
                  pinned_q[k] <= 1'b1;
                  state_q[k]  <= W_READY;
                end
              end else if (stop) begin
                state_q[k] <= W_FREE;
              end else begin
                fault_q[k] <= 1'b1;
              end
            end
          end
          W_READY: begin
            // The record leaves a cycle after its pick, to keep the round
            // robin pick off the state update path. The engine picks nothing
            // in that cycle.
            if (egress_state_q == E_READ && egress_record_q == WB_RECORD_W'(k) && !block_q[k]) begin
              state_q[k] <= W_SEND;
            end else if (stop) begin
              unpin_q[k]  <= pinned_q[k];
              pinned_q[k] <= 1'b0;
              state_q[k]  <= W_FREE;
            end else if (block_q[k]) begin
              // Committed with an error as a translation that faults for a
              // disabled function, so HEAD stays and the ring stops
              unpin_q[k]  <= pinned_q[k];
              pinned_q[k] <= 1'b0;
              fault_q[k]  <= 1'b1;
              state_q[k]  <= W_XWAIT;
            end
          end
          W_SEND: begin
            // The pin is released when egress accepts the write
            if (egress_commit && egress_record_q == WB_RECORD_W'(k)) begin
              unpin_q[k]  <= pinned_q[k];
              pinned_q[k] <= 1'b0;
              state_q[k]  <= W_COMMIT;
            end
          end
          default: begin
            if (record_release && record_release_id == WB_RECORD_W'(k)) state_q[k] <= W_FREE;
          end
        endcase

        if (load_valid_q && load_q.record == WB_RECORD_W'(k)) func_q[k] <= load_q.func;
      end
    end
  end

  // The pin handle follows the port in every cycle that its record waits for
  // a translation, and the response for the record ends the wait, which
  // leaves that response's handle. This keeps the response's context and
  // status off the handle's load enable. A record with a release still due
  // never waits, so the handle to release is kept.
  logic [WB_RECORDS-1:0] handle_follows;

  always_comb begin
    for (int k = 0; k < WB_RECORDS; k++) handle_follows[k] = state_q[k] == W_XWAIT && !fault_q[k];
  end

  // Record fields without a reset are kept apart from the block above, so
  // that rst_n does not become a load enable of theirs. A field written here
  // out of turn belongs to a record that the block above frees at once.
  always_ff @(posedge clk) begin
    for (int k = 0; k < WB_RECORDS; k++) begin
      if (state_q[k] == W_RESERVED && load_valid_q && load_q.record == WB_RECORD_W'(k)
          && load_q.unwritten) begin
        outcome_q[k] <= load_q.outcome;
      end

      if (handle_follows[k]) handle_q[k] <= xlate_rsp.handle;

      if (state_q[k] == W_XWAIT && !fault_q[k] && xrsp_mine && xrsp_record == WB_RECORD_W'(k)
          && xlate_rsp.status != XL_OK) begin
        outcome_q[k] <= fault_counter(xlate_rsp.status);
      end

      if (state_q[k] == W_READY && block_q[k]) outcome_q[k] <= CNT_DROP_VF_DISABLED;

      if (addr_write_q[k]) addr_q[k] <= xrsp_addr_q;

      if (load_valid_q && load_q.record == WB_RECORD_W'(k)) begin
        ring_q[k]      <= load_q.ring;
        count_q[k]     <= load_q.count;
        delivered_q[k] <= load_q.delivered;
        chunk_q[k]     <= load_q.chunk;
        addr_q[k]      <= load_q.addr;
      end
    end
  end

  // ===========================================================================
  // Activity for the quiesce acknowledge
  // ===========================================================================

  always_comb begin
    func_busy = '0;
    for (int k = 0; k < WB_RECORDS; k++) begin
      if (state_q[k] != W_FREE || unpin_q[k]) func_busy[func_q[k]] = 1'b1;
    end
    // A reserved record takes its function only with its load
    if (load_valid_q) func_busy[load_q.func] = 1'b1;
  end

endmodule
