// =============================================================================
// hep_xlate_checker.sv : assertions bound to the translation unit
// =============================================================================

`ifndef SYNTHESIS

module hep_xlate_checker
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter  int WALKERS   = XL_WALKERS,
  parameter  int PIN_CTXS  = XL_CTXS,
  localparam int PIN_CTX_W = $clog2(PIN_CTXS),
  localparam int PIN_SLOTS = pin_base(NUM_XL_CLIENTS, PIN_CTXS)
) (
  input logic clk,
  input logic rst_n,
  input func_ctrl_t cfg_func_ctrl,
  input logic [NUM_FUNC-1:0] reset_req_q,
  input logic [NUM_FUNC-1:0] xlate_cfg_quiesce_ack,
  input logic [NUM_FUNC-1:0] xlate_cfg_reset_ack,
  input logic xlate_tlptx_walk_valid,
  input egress_req_t xlate_tlptx_walk,
  input logic tlptx_xlate_walk_ready,
  input logic xlate_tlptx_record_valid,
  input egress_req_t xlate_tlptx_record,
  input logic tlptx_xlate_record_ready,
  input logic xlate_tlptx_record_data_valid,
  input egress_data_t xlate_tlptx_record_data,
  input logic tlptx_xlate_record_data_ready,
  input logic xlate_cpl_alloc_valid,
  input tag_alloc_req_t xlate_cpl_alloc,
  input logic cpl_xlate_alloc_ready,
  input logic cpl_xlate_done_valid,
  input logic xlate_cpl_release_valid,
  input logic client_xlate_req_valid[NUM_XL_CLIENTS],
  input xlate_req_t client_xlate_req[NUM_XL_CLIENTS],
  input logic xlate_client_req_ready[NUM_XL_CLIENTS],
  input logic xlate_client_rsp_valid[NUM_XL_CLIENTS],
  input xlate_rsp_t xlate_client_rsp[NUM_XL_CLIENTS],
  input logic client_xlate_release_valid[NUM_XL_CLIENTS],
  input pin_release_t client_xlate_release[NUM_XL_CLIENTS],
  input logic xlate_irq_fault_valid,
  input fault_rec_t xlate_irq_fault,
  input logic irq_xlate_fault_ready,
  input logic mmio_reg_req_valid,
  input reg_req_t mmio_reg_req,
  input logic reg_mmio_rsp_valid,
  // Internal state
  input logic pin_valid[NUM_XL_CLIENTS][PIN_CTXS],
  input pin_entry_t pin[NUM_XL_CLIENTS][PIN_CTXS],
  input logic take_pin_s2,
  input logic [XL_CLIENT_W-1:0] take_client_s2,
  input logic [XL_CTX_W-1:0] take_ctx_s2,
  input pin_handle_t take_handle_s2,
  input logic [XL_GEN_W-1:0] take_gen_s2,
  input logic [XL_GEN_W-1:0] current_gen_s2,
  input logic fill_write_s2,
  input logic [XL_WAY_W-1:0] fill_way_s2,
  input logic [XL_SET_W-1:0] fill_set_s2,
  input logic fault_push_s3,
  input logic fault_push_ready_s3,
  input logic waiter_alloc,
  input logic waiter_slot_free,
  input logic [NUM_FUNC-1:0] blocked_q,
  input logic attach_walk_start,
  input logic prefetch_walk_start,
  input logic walk_start,
  input logic [FUNC_W-1:0] walk_start_func,
  input logic [WALKERS-1:0] walker_idle,
  input logic [WALKERS-1:0][FUNC_W-1:0] walker_func,
  input logic [XL_WALKER_CNT_W-1:0] walker_cap,
  input logic done_valid_q,
  input logic done_match,
  input logic record_valid,
  input logic record_ready,
  input logic [PIN_SLOTS-1:0] record_snapshot,
  input logic lookup_hit_s2,
  input logic [FUNC_W-1:0] lookup_func_s2,
  input logic [XL_SET_W-1:0] lookup_set_s2,
  input logic [XL_WAY_W-1:0] lookup_way_s2,
  input logic [XL_WAYS-1:0] kill_ways_s2,
  input logic [XL_SET_W-1:0] kill_set_s2,
  input logic raise_s2,
  input logic [FUNC_W-1:0] raise_func_s2,
  input logic [NUM_FUNC-1:0] raise_ok,
  input logic [NUM_FUNC-1:0] raised,
  input logic sweep_active,
  input logic kill_valid_s2,
  input logic [FUNC_W-1:0] kill_func_s2,
  input logic [XL_BOUND_W-1:0] kill_first_s2,
  input logic [XL_BOUND_W-1:0] kill_limit_s2,
  input logic [WALKERS-1:0][XL_VPN_W-1:0] walker_vpn,
  input logic [WALKERS-1:0] kill_restart,
  input logic [WALKERS-1:0] walker_refuse,
  input logic [WALKERS-1:0] walker_deliver,
  input logic [WALKERS-1:0] kill_stale
);

  localparam int PIN_COUNT_MAX = (1 << XL_PIN_COUNT_W) - 1;

  // ===========================================================================
  // Handshakes hold until taken
  // ===========================================================================

  a_walk_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_tlptx_walk_valid && !tlptx_xlate_walk_ready |=>
      xlate_tlptx_walk_valid && $stable(
    xlate_tlptx_walk
  ));

  a_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_tlptx_record_valid && !tlptx_xlate_record_ready |=>
      xlate_tlptx_record_valid && $stable(
    xlate_tlptx_record
  ));

  a_record_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_tlptx_record_data_valid && !tlptx_xlate_record_data_ready |=>
      xlate_tlptx_record_data_valid && $stable(
    xlate_tlptx_record_data
  ));

  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_cpl_alloc_valid && !cpl_xlate_alloc_ready |=>
      xlate_cpl_alloc_valid && $stable(
    xlate_cpl_alloc
  ));

  a_fault_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_irq_fault_valid && !irq_xlate_fault_ready |=>
      xlate_irq_fault_valid && $stable(
    xlate_irq_fault
  ));

  a_alloc_one_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_cpl_alloc_valid |-> (xlate_cpl_alloc.lines == READ_LINES_W'(1)) &&
      !xlate_cpl_alloc.reserved);

  // ===========================================================================
  // Egress content and the quiesce point
  // ===========================================================================

  // Each egress port carries one TLP class
  a_walk_port_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_tlptx_walk_valid |-> (xlate_tlptx_walk.kind == EG_MEM_RD) &&
      (xlate_tlptx_walk.byte_count == BYTE_COUNT_W'(8)) && (xlate_tlptx_walk.addr[2:0] == '0));

  a_record_port_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_tlptx_record_valid |-> (xlate_tlptx_record.kind == EG_MEM_WR) &&
      (xlate_tlptx_record.byte_count == BYTE_COUNT_W'(8)) &&
      (xlate_tlptx_record.addr[2:0] == '0));

  a_no_read_after_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_tlptx_walk_valid && tlptx_xlate_walk_ready |->
      !flag_of(
    cfg_func_ctrl.quiesced, xlate_tlptx_walk.func
  ));

  a_no_record_after_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_tlptx_record_valid && tlptx_xlate_record_ready |->
      !flag_of(
    cfg_func_ctrl.quiesced, xlate_tlptx_record.func
  ));

  a_record_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_tlptx_record_data_valid |-> xlate_tlptx_record_data.last);

  // ===========================================================================
  // Bus Master Enable
  // ===========================================================================

  // Open functions of the last three cycles at the port, newest first
  logic [2:0][NUM_FUNC-1:0] open_past_q;
  logic                     alloc_waiting_q;
  logic                     record_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_past_q      <= '1;
      alloc_waiting_q  <= 1'b0;
      record_waiting_q <= 1'b0;
    end else begin
      open_past_q      <= {open_past_q[1:0], cfg_func_ctrl.enable & cfg_func_ctrl.bus_master};
      alloc_waiting_q  <= xlate_cpl_alloc_valid && !cpl_xlate_alloc_ready;
      record_waiting_q <= xlate_tlptx_record_valid && !tlptx_xlate_record_ready;
    end
  end

  // A new walk tag request is for a function that was open three cycles
  // before, and a new completion record follows two cycles of PF Bus Master
  // Enable. Requests and records already shown are held until taken.
  a_alloc_master :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_cpl_alloc_valid && !alloc_waiting_q |-> flag_of(
    open_past_q[2], xlate_cpl_alloc.func
  ));

  a_record_master :
  assert property (@(posedge clk) disable iff (!rst_n)
    xlate_tlptx_record_valid && !record_waiting_q |-> open_past_q[1][PF_FUNC]);

  // A walker refused its next level delivers its fault and is idle after it
  for (genvar w = 0; w < WALKERS; w++) begin : g_refuse
    a_refuse_delivers :
    assert property (@(posedge clk) disable iff (!rst_n)
      walker_refuse[w] |-> walker_deliver[w] ##1 walker_idle[w]);
  end

  // ===========================================================================
  // Completion tracker
  // ===========================================================================

  a_release_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) xlate_cpl_release_valid |-> $past(
    cpl_xlate_done_valid
  ));

  a_done_has_walker :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid_q |-> done_match);

  // ===========================================================================
  // Lookups: one response for each pinning request
  // ===========================================================================

  logic open_q[NUM_XL_CLIENTS][XL_CTXS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
        for (int x = 0; x < XL_CTXS; x++) begin
          open_q[c][x] <= 1'b0;
        end
      end
    end else begin
      for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
        for (int x = 0; x < XL_CTXS; x++) begin
          if (client_xlate_req_valid[c] && xlate_client_req_ready[c] &&
              client_xlate_req[c].pin && (32'(client_xlate_req[c].ctx) == x)) begin
            open_q[c][x] <= 1'b1;
          end else if (xlate_client_rsp_valid[c] && (32'(xlate_client_rsp[c].ctx) == x)) begin
            open_q[c][x] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_XL_CLIENTS; c++) begin : g_client
    // The ready is combinational, so the held request is compared with a
    // registered copy rather than through $stable.
    xlate_req_t held_q;
    logic       waiting_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= client_xlate_req_valid[c] && !xlate_client_req_ready[c];
      end
    end

    always_ff @(posedge clk) begin
      held_q <= client_xlate_req[c];
    end

    a_request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q |-> client_xlate_req_valid[c] && (client_xlate_req[c] == held_q));

    a_response_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
      xlate_client_rsp_valid[c] |-> open_q[c][xlate_client_rsp[c].ctx]);

    a_one_lookup_per_context :
    assert property (@(posedge clk) disable iff (!rst_n)
      client_xlate_req_valid[c] && xlate_client_req_ready[c] && client_xlate_req[c].pin |->
        !open_q[c][client_xlate_req[c].ctx]);

    // A release names the pin that its context holds (no underflow)
    a_release_held_pin :
    assert property (@(posedge clk) disable iff (!rst_n)
      client_xlate_release_valid[c] |->
        pin_valid[c][PIN_CTX_W'(client_xlate_release[c].ctx)] &&
        (pin[c][PIN_CTX_W'(client_xlate_release[c].ctx)].handle == client_xlate_release[c].handle));
  end

  // ===========================================================================
  // Pins
  // ===========================================================================

  // A context takes a new pin only after releasing the one it held
  a_one_pin_per_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_pin_s2 |-> !pin_valid[take_client_s2][PIN_CTX_W'(take_ctx_s2)] ||
      (client_xlate_release_valid[take_client_s2] &&
       (client_xlate_release[take_client_s2].ctx == take_ctx_s2)));

  // Pins on one entry stay within the pin count width (no overflow)
  function automatic int pins_on(pin_handle_t handle);
    int count;
    count = 0;
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      for (int x = 0; x < PIN_CTXS; x++) begin
        if (pin_valid[c][x] && (pin[c][x].handle == handle)) count++;
      end
    end
    return count;
  endfunction

  a_pin_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) take_pin_s2 |-> pins_on(
    take_handle_s2
  ) < PIN_COUNT_MAX);

  // A pin is taken only on an entry of the function's current generation
  a_pin_current_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_pin_s2 |-> take_gen_s2 == current_gen_s2);

  a_fill_spares_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write_s2 |-> pins_on(
    pin_handle_t'({fill_set_s2, fill_way_s2})
  ) == 0);

  // ===========================================================================
  // Credits and invalidation records
  // ===========================================================================

  a_fault_fifo_space :
  assert property (@(posedge clk) disable iff (!rst_n) fault_push_s3 |-> fault_push_ready_s3);

  a_waiter_space :
  assert property (@(posedge clk) disable iff (!rst_n) waiter_alloc |-> waiter_slot_free);

  // ===========================================================================
  // Walk starts and queued prefetches
  // ===========================================================================

  a_one_walk_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(attach_walk_start && prefetch_walk_start));

  a_walk_start_open :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> !flag_of(
    blocked_q, walk_start_func
  ));

  // A walk starts only while its function holds fewer walkers than the cap.
  // The walker state goes in as arguments, so that the property samples it.
  // The cap register reaches the walkers' flags two cycles after a write.
  function automatic int walkers_of(logic [WALKERS-1:0] idle, logic [WALKERS-1:0][FUNC_W-1:0] funcs,
                                    logic [FUNC_W-1:0] func);
    int count;
    count = 0;
    for (int w = 0; w < WALKERS; w++) begin
      if (!idle[w] && (funcs[w] == func)) count++;
    end
    return count;
  endfunction

  a_walker_cap :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> walkers_of(
    walker_idle, walker_func, walk_start_func
  ) < $past(
    walker_cap, 2
  ));

  a_walker_cap_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (walker_cap != '0) && (walker_cap <= XL_WALKER_CNT_W'(WALKERS)));

  // A command in S2 restarts the active walks of its function whose page it
  // covers and marks the function's other walks. The walkers compare in S1,
  // so the result is checked here against each walker's page as it stands.
  for (genvar w = 0; w < WALKERS; w++) begin : g_walker
    logic [XL_BOUND_W-1:0] page;
    logic                  active;
    logic                  covered;

    assign page    = {1'b0, walker_vpn[w]};
    assign active  = kill_valid_s2 && !walker_idle[w] && (walker_func[w] == kill_func_s2);
    assign covered = (page >= kill_first_s2) && (page < kill_limit_s2);

    a_kill_restart :
    assert property (@(posedge clk) disable iff (!rst_n) kill_restart[w] == (active && covered));

    a_kill_stale :
    assert property (@(posedge clk) disable iff (!rst_n) kill_stale[w] == (active && !covered));
  end

  a_record_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_valid && record_ready |-> record_snapshot == '0);

  // ===========================================================================
  // Reset protocol
  // ===========================================================================

  a_quiesce_ack_level :
  assert property (@(posedge clk) disable iff (!rst_n) (xlate_cfg_quiesce_ack & ~$past(
    cfg_func_ctrl.quiesce_req, 2
  )) == '0);

  a_reset_ack_level :
  assert property (@(posedge clk) disable iff (!rst_n) (xlate_cfg_reset_ack & ~$past(
    cfg_func_ctrl.reset_req, 2
  )) == '0);

  // ===========================================================================
  // Kills and generations
  // ===========================================================================

  // Rule X2: a lookup deciding in the cycle after a kill or a raise read the
  // IOTLB before it, so it must not hit what that kill or raise removed
  logic [ XL_WAYS-1:0] kill_ways_q;
  logic [XL_SET_W-1:0] kill_set_q;
  logic                raise_q;
  logic [  FUNC_W-1:0] raise_func_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_ways_q <= '0;
      raise_q     <= 1'b0;
    end else begin
      kill_ways_q <= kill_ways_s2;
      raise_q     <= raise_s2;
    end
  end

  always_ff @(posedge clk) begin
    kill_set_q   <= kill_set_s2;
    raise_func_q <= raise_func_s2;
  end

  a_lookup_sees_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_hit_s2 |-> !(kill_ways_q[lookup_way_s2] && (kill_set_q == lookup_set_s2)));

  a_lookup_sees_raise :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_hit_s2 |-> !(raise_q && (raise_func_q == lookup_func_s2)));

  // A function reset never waits for the scrub
  a_raise_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) (reset_req_q & ~raised & ~raise_ok) == '0);

  // Longest scrub pass, from the specification, section Pinning and
  // invalidation
  localparam int SWEEP_PASS_MAX = 1800;

  int unsigned sweep_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cycles_q <= 0;
    end else begin
      sweep_cycles_q <= sweep_active ? sweep_cycles_q + 1 : 0;
    end
  end

  a_sweep_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_cycles_q <= SWEEP_PASS_MAX);

  // ===========================================================================
  // Register reads
  // ===========================================================================

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmio_reg_req_valid && !mmio_reg_req.write |-> ##2 reg_mmio_rsp_valid);

  a_no_spurious_read :
  assert property (@(posedge clk) disable iff (!rst_n) reg_mmio_rsp_valid |-> $past(
    mmio_reg_req_valid && !mmio_reg_req.write, 2
  ));

endmodule

bind hep_xlate hep_xlate_checker #(
  .WALKERS (WALKERS),
  .PIN_CTXS(PIN_CTXS)
) u_checker (
  .clk                       (clk),
  .rst_n                     (rst_n),
  .cfg_func_ctrl             (cfg_func_ctrl),
  .reset_req_q               (cfg_func_ctrl_q.reset_req),
  .xlate_cfg_quiesce_ack     (xlate_cfg_quiesce_ack),
  .xlate_cfg_reset_ack       (xlate_cfg_reset_ack),
  .xlate_tlptx_walk_valid    (xlate_tlptx_walk_valid),
  .xlate_tlptx_walk          (xlate_tlptx_walk),
  .tlptx_xlate_walk_ready    (tlptx_xlate_walk_ready),
  .xlate_tlptx_record_valid  (xlate_tlptx_record_valid),
  .xlate_tlptx_record        (xlate_tlptx_record),
  .tlptx_xlate_record_ready  (tlptx_xlate_record_ready),
  .xlate_tlptx_record_data_valid(xlate_tlptx_record_data_valid),
  .xlate_tlptx_record_data   (xlate_tlptx_record_data),
  .tlptx_xlate_record_data_ready(tlptx_xlate_record_data_ready),
  .xlate_cpl_alloc_valid     (xlate_cpl_alloc_valid),
  .xlate_cpl_alloc           (xlate_cpl_alloc),
  .cpl_xlate_alloc_ready     (cpl_xlate_alloc_ready),
  .cpl_xlate_done_valid      (cpl_xlate_done_valid),
  .xlate_cpl_release_valid   (xlate_cpl_release_valid),
  .client_xlate_req_valid    (client_xlate_req_valid),
  .client_xlate_req          (client_xlate_req),
  .xlate_client_req_ready    (xlate_client_req_ready),
  .xlate_client_rsp_valid    (xlate_client_rsp_valid),
  .xlate_client_rsp          (xlate_client_rsp),
  .client_xlate_release_valid(client_xlate_release_valid),
  .client_xlate_release      (client_xlate_release),
  .xlate_irq_fault_valid     (xlate_irq_fault_valid),
  .xlate_irq_fault           (xlate_irq_fault),
  .irq_xlate_fault_ready     (irq_xlate_fault_ready),
  .mmio_reg_req_valid        (mmio_reg_req_valid),
  .mmio_reg_req              (mmio_reg_req),
  .reg_mmio_rsp_valid        (reg_mmio_rsp_valid),
  .pin_valid                 (u_pipe.u_pins.pin_valid_q),
  .pin                       (u_pipe.u_pins.pin_q),
  .take_pin_s2               (u_pipe.take_pin_s2),
  .take_client_s2            (u_pipe.s2_q.client),
  .take_ctx_s2               (u_pipe.s2_q.req.ctx),
  .take_handle_s2            (u_pipe.take_entry_s2.handle),
  .take_gen_s2               (u_pipe.s2_entry_q[u_pipe.s2_hit_way].gen),
  .current_gen_s2            (hep_xlate_pkg::gen_of(u_pipe.gen_q, u_pipe.s2_q.req.func)),
  .fill_write_s2             (u_pipe.fill_write),
  .fill_way_s2               (u_pipe.fill_way),
  .fill_set_s2               (u_pipe.s2_q.set),
  .fault_push_s3             (u_pipe.s3_fault_q),
  .fault_push_ready_s3       (u_pipe.fault_push_ready),
  .waiter_alloc              (u_walk.u_waiters.miss_alloc),
  .waiter_slot_free          (u_walk.u_waiters.waiter_state_q[u_walk.u_waiters.miss_slot] == 2'd0),
  .blocked_q                 (cfg_func_ctrl_q.quiesce_req | cfg_func_ctrl_q.reset_req),
  .attach_walk_start         (u_walk.u_waiters.attach_walk_start),
  .prefetch_walk_start       (u_walk.u_waiters.prefetch_start),
  .walk_start                (u_walk.attach_start),
  .walk_start_func           (u_walk.attach_func),
  .walker_idle               (u_walk.walker_idle),
  .walker_func               (u_walk.walker_func),
  .walker_cap                (regs_walker_cap),
  .done_valid_q              (u_walk.done_valid_q),
  .done_match                (u_walk.done_match),
  .record_valid              (u_inval.inval_record_valid),
  .record_ready              (u_inval.inval_record_ready),
  .record_snapshot           (u_inval.snap_q[u_inval.record_id_q]),
  .lookup_hit_s2             (u_pipe.s2_lookup && u_pipe.s2_hit),
  .lookup_func_s2            (u_pipe.s2_q.req.func),
  .lookup_set_s2             (u_pipe.s2_q.set),
  .lookup_way_s2             (u_pipe.s2_hit_way),
  .kill_ways_s2              (u_pipe.kill_ways),
  .kill_set_s2               (u_pipe.s2_q.set),
  .raise_s2                  (u_pipe.raise_s2),
  .raise_func_s2             (u_pipe.s2_q.req.func),
  .raise_ok                  (u_pipe.raise_ok),
  .raised                    (u_pipe.pipe_raised),
  .sweep_active              (u_pipe.u_gen.sweep_q),
  .kill_valid_s2             (pipe_walk_kill_valid_s2),
  .kill_func_s2              (u_pipe.s2_q.req.func),
  .kill_first_s2             (u_pipe.s2_q.first),
  .kill_limit_s2             (u_pipe.s2_q.limit),
  .walker_vpn                (u_walk.walker_vpn),
  .kill_restart              (u_walk.kill_restart),
  .walker_refuse             (u_walk.refuse),
  .walker_deliver            (u_walk.deliver),
  .kill_stale                (u_walk.kill_stale)
);

`endif
