// =============================================================================
// hep_xlate_pins.sv : published pins and invalidation snapshots
// =============================================================================

module hep_xlate_pins
  import hep_pkg::*;
  import hep_xlate_pkg::*;
#(
  parameter  int PIN_CTXS  = XL_CTXS,
  localparam int PIN_SLOTS = pin_base(NUM_XL_CLIENTS, PIN_CTXS)
) (
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic                           client_xlate_release_valid[NUM_XL_CLIENTS],
  input  pin_release_t                   client_xlate_release      [NUM_XL_CLIENTS],
  input  logic                           pipe_pins_take_s2,
  input  logic         [XL_CLIENT_W-1:0] pipe_pins_client_s2,
  input  logic         [   XL_CTX_W-1:0] pipe_pins_ctx_s2,
  input  pin_entry_t                     pipe_pins_entry_s2,
  input  logic         [   XL_SET_W-1:0] pipe_pins_set_s1,
  output logic         [    XL_WAYS-1:0] pins_pipe_pinned_s1,
  input  logic         [     FUNC_W-1:0] pipe_pins_func_s1,
  input  logic         [ XL_BOUND_W-1:0] pipe_pins_first_s1,
  input  logic         [ XL_BOUND_W-1:0] pipe_pins_limit_s1,
  output logic         [  PIN_SLOTS-1:0] pins_inval_snapshot_s2,
  output logic         [  PIN_SLOTS-1:0] pins_inval_released
);

  // ===========================================================================
  // Pin table
  // ===========================================================================

  // Each client has slots below its own pin count only. The rest of its row
  // reads as never pinned and is left out of the flat slot vectors.
  logic       pin_valid_q[NUM_XL_CLIENTS][PIN_CTXS];
  pin_entry_t pin_q      [NUM_XL_CLIENTS][PIN_CTXS];

  for (genvar c = 0; c < NUM_XL_CLIENTS; c++) begin : g_pin_client
    for (genvar x = 0; x < PIN_CTXS; x++) begin : g_pin_slot
      if (x < client_pins(c, PIN_CTXS)) begin : g_slot
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pin_valid_q[c][x] <= 1'b0;
          end else if (pipe_pins_take_s2 && (32'(pipe_pins_client_s2) == c) &&
                       (32'(pipe_pins_ctx_s2) == x)) begin
            pin_valid_q[c][x] <= 1'b1;
          end else if (client_xlate_release_valid[c] &&
                       (32'(client_xlate_release[c].ctx) == x)) begin
            pin_valid_q[c][x] <= 1'b0;
          end
        end

        always_ff @(posedge clk) begin
          if (pipe_pins_take_s2 && (32'(pipe_pins_client_s2) == c) &&
              (32'(pipe_pins_ctx_s2) == x)) begin
            pin_q[c][x] <= pipe_pins_entry_s2;
          end
        end

        assign pins_inval_released[pin_base(c, PIN_CTXS)+x] = client_xlate_release_valid[c] &&
            (32'(client_xlate_release[c].ctx) == x);
      end else begin : g_none
        assign pin_valid_q[c][x] = 1'b0;
        assign pin_q[c][x]       = '0;
      end
    end
  end

  // ===========================================================================
  // Ways pinned in the set read by S1
  // ===========================================================================

  always_comb begin
    pins_pipe_pinned_s1 = '0;
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      for (int x = 0; x < client_pins(c, PIN_CTXS); x++) begin
        if (pin_valid_q[c][x] && (pin_q[c][x].handle.set == pipe_pins_set_s1)) begin
          pins_pipe_pinned_s1[pin_q[c][x].handle.way] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Snapshot of pins in the command range
  // ===========================================================================

  function automatic logic overlaps(logic [FUNC_W-1:0] pin_func, logic [XL_VPN_W-1:0] pin_vpn,
                                    page_size_e pin_size, logic [FUNC_W-1:0] func,
                                    logic [XL_BOUND_W-1:0] first, logic [XL_BOUND_W-1:0] limit);
    logic [XL_BOUND_W-1:0] base;
    logic [XL_BOUND_W-1:0] top;
    base = {1'b0, pin_vpn};
    top  = {1'b0, pin_vpn | size_mask(pin_size)};
    return (pin_func == func) && (base < limit) && (top >= first);
  endfunction

  // The compares run while the command is in S1, one cycle ahead of its
  // snapshot, to keep them off the S2 path. In between, the pin table can
  // lose pins by release and gain the one pin taken by the lookup in S2, so
  // the compare of that pin is made on the take and replaces its slot.
  logic [  PIN_SLOTS-1:0] overlap_q;
  logic                   take_q;
  logic                   take_overlap_q;
  logic [XL_CLIENT_W-1:0] take_client_q;
  logic [   XL_CTX_W-1:0] take_ctx_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      for (int x = 0; x < client_pins(c, PIN_CTXS); x++) begin
        overlap_q[pin_base(c, PIN_CTXS)+x] <= pin_valid_q[c][x] && overlaps(
          pin_q[c][x].func,
          pin_q[c][x].vpn,
          pin_q[c][x].size,
          pipe_pins_func_s1,
          pipe_pins_first_s1,
          pipe_pins_limit_s1
        );
      end
    end
    take_overlap_q <= overlaps(
      pipe_pins_entry_s2.func,
      pipe_pins_entry_s2.vpn,
      pipe_pins_entry_s2.size,
      pipe_pins_func_s1,
      pipe_pins_first_s1,
      pipe_pins_limit_s1
    );
    take_client_q <= pipe_pins_client_s2;
    take_ctx_q <= pipe_pins_ctx_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else begin
      take_q <= pipe_pins_take_s2;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      for (int x = 0; x < client_pins(c, PIN_CTXS); x++) begin
        if (take_q && (32'(take_client_q) == c) && (32'(take_ctx_q) == x)) begin
          pins_inval_snapshot_s2[pin_base(c, PIN_CTXS)+x] = take_overlap_q;
        end else begin
          pins_inval_snapshot_s2[pin_base(c, PIN_CTXS)+x] =
              overlap_q[pin_base(c, PIN_CTXS)+x] && pin_valid_q[c][x];
        end
      end
    end
  end

endmodule
