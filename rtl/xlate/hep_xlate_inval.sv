// =============================================================================
// hep_xlate_inval.sv : invalidation command slots and completion records
// =============================================================================

module hep_xlate_inval
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter int PIN_SLOTS = XL_PIN_SLOTS
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  func_ctrl_t                      cfg_func_ctrl,
  input  logic                            regs_inval_cmd_valid,
  input  inv_cmd_t                        regs_inval_cmd,
  output logic                            inval_regs_discard,
  output logic         [XL_CMD_CNT_W-1:0] inval_regs_free,
  output logic                            inval_pipe_valid,
  output inval_t                          inval_pipe_cmd,
  input  logic                            pipe_inval_ready,
  input  logic                            pipe_inval_done_s2,
  input  logic         [    XL_CMD_W-1:0] pipe_inval_cmd_s2,
  input  logic         [   PIN_SLOTS-1:0] pipe_inval_snapshot_s2,
  input  logic         [   PIN_SLOTS-1:0] pipe_inval_released,
  output logic                            inval_record_valid,
  output egress_req_t                     inval_record,
  input  logic                            inval_record_ready,
  output logic                            inval_data_valid,
  output egress_data_t                    inval_data,
  input  logic                            inval_data_ready,
  output logic                            inval_busy
);

  typedef enum logic [1:0] {
    C_FREE   = 2'd0,
    C_QUEUED = 2'd1,
    C_PIPE   = 2'd2,
    C_WAIT   = 2'd3
  } cmd_state_e;

  localparam int RECORD_BYTES = 8;

  cmd_state_e                    state_q  [XL_CMDS];
  inv_cmd_t                      cmd_q    [XL_CMDS];
  logic       [   PIN_SLOTS-1:0] snap_q   [XL_CMDS];
  logic                          pf_reset;
  logic                          pf_master;

  assign pf_reset = cfg_func_ctrl.reset_req[PF_FUNC];

  // ===========================================================================
  // Slot allocation and issue order
  // ===========================================================================

  logic                    free_any;
  logic [    XL_CMD_W-1:0] free_slot;
  logic                    accept;
  logic [    XL_CMD_W-1:0] order_q   [XL_CMDS];
  logic [    XL_CMD_W-1:0] head_q;
  logic [    XL_CMD_W-1:0] tail_q;
  logic [XL_CMD_CNT_W-1:0] queued_q;
  logic                    issue;

  always_comb begin
    free_any        = 1'b0;
    free_slot       = '0;
    inval_regs_free = '0;
    for (int k = XL_CMDS - 1; k >= 0; k--) begin
      if (state_q[k] == C_FREE) begin
        free_any        = 1'b1;
        free_slot       = XL_CMD_W'(k);
        inval_regs_free = inval_regs_free + 1'b1;
      end
    end
  end

  assign accept             = regs_inval_cmd_valid && free_any;
  assign inval_regs_discard = regs_inval_cmd_valid && !free_any;
  assign issue              = inval_pipe_valid && pipe_inval_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      queued_q <= '0;
    end else if (pf_reset) begin
      head_q   <= '0;
      tail_q   <= '0;
      queued_q <= '0;
    end else begin
      if (accept) begin
        tail_q <= tail_q + 1'b1;
      end
      if (issue) begin
        head_q <= head_q + 1'b1;
      end
      queued_q <= queued_q + XL_CMD_CNT_W'(accept) - XL_CMD_CNT_W'(issue);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      order_q[tail_q]  <= free_slot;
      cmd_q[free_slot] <= regs_inval_cmd;
    end
  end

  always_comb begin
    inval_pipe_valid     = queued_q != '0;
    inval_pipe_cmd.cmd   = order_q[head_q];
    inval_pipe_cmd.func  = cmd_q[order_q[head_q]].func;
    inval_pipe_cmd.scope = cmd_q[order_q[head_q]].scope;
    inval_pipe_cmd.page  = cmd_q[order_q[head_q]].page;
    inval_pipe_cmd.first = cmd_q[order_q[head_q]].first;
    inval_pipe_cmd.limit = cmd_q[order_q[head_q]].limit;
  end

  // ===========================================================================
  // Completion records
  // ===========================================================================

  logic                record_busy_q;
  logic                data_busy_q;
  logic [XL_CMD_W-1:0] record_id_q;
  logic [ XL_CMDS-1:0] record_ready;
  logic                record_start;
  logic                record_pick;
  logic [XL_CMD_W-1:0] record_pick_id;
  logic                record_done;

  always_comb begin
    for (int k = 0; k < XL_CMDS; k++) begin
      record_ready[k] = (state_q[k] == C_WAIT) && (snap_q[k] == '0);
    end
  end

  // Round robin over the ready slots, so a stream of new commands cannot hold
  // back the record of a higher slot past the record bound
  hep_rr_arbiter #(
    .COUNT(XL_CMDS)
  ) u_record_arbiter (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (record_ready),
    .advance    (record_start),
    .grant_valid(record_pick),
    .grant_index(record_pick_id)
  );

  assign pf_master = cfg_func_ctrl.bus_master[PF_FUNC];

  // Records carry the PF's ID, so none starts while the PF quiesces or has
  // Bus Master Enable clear. Held records wait in their slots, which a PF
  // reset frees, and a record already presented is sent with its payload.
  assign record_start = !record_busy_q && !data_busy_q && record_pick && pf_master &&
                        !cfg_func_ctrl.quiesce_req[PF_FUNC] && !pf_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_busy_q <= 1'b0;
      data_busy_q   <= 1'b0;
      record_id_q   <= '0;
    end else begin
      if (!record_busy_q && !data_busy_q) begin
        record_busy_q <= record_start;
        record_id_q   <= record_pick_id;
      end else if (record_busy_q && inval_record_ready) begin
        record_busy_q <= 1'b0;
        data_busy_q   <= 1'b1;
      end else if (data_busy_q && inval_data_ready) begin
        data_busy_q <= 1'b0;
      end
    end
  end

  assign record_done = data_busy_q && inval_data_ready;

  always_comb begin
    inval_record            = '0;
    inval_record.kind       = EG_MEM_WR;
    inval_record.func       = FUNC_W'(PF_FUNC);
    inval_record.addr       = cmd_q[record_id_q].record;
    inval_record.byte_count = BYTE_COUNT_W'(RECORD_BYTES);
    inval_data              = '0;
    inval_data.data[31:0]   = cmd_q[record_id_q].cookie;
    inval_data.data[63:32]  = 32'd1;
    inval_data.last         = 1'b1;
  end

  assign inval_record_valid = record_busy_q;
  assign inval_data_valid   = data_busy_q;
  assign inval_busy         = record_busy_q || data_busy_q;

  // ===========================================================================
  // Slot state and snapshots
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < XL_CMDS; k++) begin
        state_q[k] <= C_FREE;
      end
    end else begin
      for (int k = 0; k < XL_CMDS; k++) begin
        if (pf_reset) begin
          state_q[k] <= C_FREE;
        end else if (accept && (free_slot == XL_CMD_W'(k))) begin
          state_q[k] <= C_QUEUED;
        end else if (issue && (order_q[head_q] == XL_CMD_W'(k))) begin
          state_q[k] <= C_PIPE;
        end else if (pipe_inval_done_s2 && (pipe_inval_cmd_s2 == XL_CMD_W'(k)) &&
                     (state_q[k] == C_PIPE)) begin
          state_q[k] <= C_WAIT;
        end else if (record_done && (record_id_q == XL_CMD_W'(k))) begin
          state_q[k] <= C_FREE;
        end
      end
    end
  end

  // A pin released in the snapshot cycle is already gone
  always_ff @(posedge clk) begin
    for (int k = 0; k < XL_CMDS; k++) begin
      if (pipe_inval_done_s2 && (pipe_inval_cmd_s2 == XL_CMD_W'(k))) begin
        snap_q[k] <= pipe_inval_snapshot_s2 & ~pipe_inval_released;
      end else begin
        snap_q[k] <= snap_q[k] & ~pipe_inval_released;
      end
    end
  end

endmodule
