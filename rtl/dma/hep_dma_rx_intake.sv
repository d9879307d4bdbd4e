// =============================================================================
// hep_dma_rx_intake.sv : RX DMA frame intake, context caps and holds
// =============================================================================

module hep_dma_rx_intake
  import hep_pkg::*;
#(
  parameter  int unsigned CONTEXTS  = DMA_RX_CTX,
  parameter  int unsigned CAP_W     = 6,
  localparam int unsigned CTX_W     = $clog2(CONTEXTS),
  localparam int unsigned FUNC_SPAN = 1 << FUNC_W
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  func_ctrl_t                 cfg_func_ctrl,
  output logic       [ NUM_FUNC-1:0] dmarx_cfg_quiesce_ack,
  output logic       [ NUM_FUNC-1:0] dmarx_cfg_reset_ack,
  input  logic                       port0_dmarx_frame_valid,
  input  rx_frame_t                  port0_dmarx_frame,
  output logic                       dmarx_port0_frame_ready,
  input  logic                       port1_dmarx_frame_valid,
  input  rx_frame_t                  port1_dmarx_frame,
  output logic                       dmarx_port1_frame_ready,
  input  reg_req_t                   mmio_reg_req,
  input  logic                       mmio_reg_req_valid,
  output logic                       reg_mmio_rsp_valid,
  output reg_rsp_t                   reg_mmio_rsp,
  input  logic       [ CONTEXTS-1:0] ctx_free,
  input  logic                       finish_from_intake,
  input  logic                       finish_from_ctx,
  input  logic       [   FUNC_W-1:0] finish_func,
  output rx_frame_t                  intake_frame_q,
  output logic                       intake_port_q,
  output logic                       intake_disabled,
  output logic                       intake_drop,
  output logic                       alloc,
  output logic       [    CTX_W-1:0] alloc_ctx,
  output logic       [FUNC_SPAN-1:0] func_quiesce,
  output logic       [ NUM_FUNC-1:0] dmarx_port_func_ready
);

  localparam logic [CAP_W-1:0] CAP_MAX = CAP_W'(DMA_RX_CTX / 2);
  localparam logic [9:0] CAP_REGION = PF_DMA_RX_BASE[19:10];
  localparam int unsigned INTAKE_DEPTH = 2;
  localparam int unsigned INTAKE_W = $clog2(INTAKE_DEPTH + 1);

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Function state padded to the whole index range. An index above the last
  // VF then reads as a closed function rather than past the end.
  logic [FUNC_SPAN-1:0] func_open;
  logic [    CAP_W-1:0] cap_view  [FUNC_SPAN];

  logic [    CAP_W-1:0] ctx_cap_q [ NUM_FUNC];
  logic [   FUNC_W-1:0] reg_func;
  logic                 reg_hit;

  assign reg_func = mmio_reg_req.offset[9:3];
  assign reg_hit  = !mmio_reg_req.vf_bar && (mmio_reg_req.offset[19:10] == CAP_REGION) &&
                    (mmio_reg_req.offset[2:0] == 3'd0) && (reg_func < FUNC_W'(NUM_FUNC));

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_cap
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_cap_q[f] <= CAP_MAX;
      end else if (cfg_func_ctrl.reset_req[PF_FUNC]) begin
        ctx_cap_q[f] <= CAP_MAX;
      end else if (mmio_reg_req_valid && mmio_reg_req.write && reg_hit &&
                   mmio_reg_req.byte_enable[0] && reg_func == FUNC_W'(f)) begin
        ctx_cap_q[f] <= (mmio_reg_req.wdata[CAP_W-1:0] > CAP_MAX) ? CAP_MAX :
            mmio_reg_req.wdata[CAP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
      reg_mmio_rsp       <= '0;
    end else begin
      reg_mmio_rsp_valid <= mmio_reg_req_valid && !mmio_reg_req.write;
      if (mmio_reg_req_valid && !mmio_reg_req.write) begin
        reg_mmio_rsp.rdata <= reg_hit ? 64'(cap_view[reg_func]) : '0;
      end
    end
  end

  // ===========================================================================
  // Frames taken from the ports
  // ===========================================================================

  // The ready of each port is a register, chosen in the cycle before from the
  // function that the port presents then. A port shows the function of an
  // offer from the cycle before its valid and holds it while the offer
  // stands, so the choice is exact for the offer that it meets.
  logic                      ready0_q;
  logic                      ready1_q;
  logic                      prefer1_q;
  logic                      take0;
  logic                      take1;
  logic                      take;
  rx_frame_t                 take_frame;
  logic                      intake_valid;
  logic                      intake_push_ready;
  logic                      intake_done;
  logic      [ INTAKE_W-1:0] intake_count;
  logic      [ INTAKE_W-1:0] intake_count_next;
  logic                      intake_room_next;
  logic      [FUNC_SPAN-1:0] take_ok_next;
  logic                      want0;
  logic                      want1;
  logic                      ready0_next;
  logic                      ready1_next;

  assign dmarx_port0_frame_ready = ready0_q;
  assign dmarx_port1_frame_ready = ready1_q;

  assign take0 = port0_dmarx_frame_valid && ready0_q;
  assign take1 = port1_dmarx_frame_valid && ready1_q;
  assign take = take0 || take1;
  assign take_frame = take1 ? port1_dmarx_frame : port0_dmarx_frame;

  assign func_open = {
    {(FUNC_SPAN - NUM_FUNC) {1'b0}},
    cfg_func_ctrl.enable & cfg_func_ctrl.bus_master & ~cfg_func_ctrl.quiesce_req
  };
  assign func_quiesce = {{(FUNC_SPAN - NUM_FUNC) {1'b0}}, cfg_func_ctrl.quiesce_req};

  // Taken frames wait in a queue of two, so a port can be ready in the cycle
  // after a take
  hep_fifo #(
    .WIDTH  ($bits(rx_frame_t) + 1),
    .DEPTH  (INTAKE_DEPTH),
    .USE_RAM(1'b0)
  ) u_intake_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(take),
    .push_ready_o(intake_push_ready),
    .push_data_i ({take_frame, take1}),
    .pop_valid_o (intake_valid),
    .pop_ready_i (intake_done),
    .pop_data_o  ({intake_frame_q, intake_port_q}),
    .count_o     (intake_count)
  );

  assign intake_count_next = intake_count + INTAKE_W'(take) - INTAKE_W'(intake_done);
  assign intake_room_next  = (intake_count_next < INTAKE_W'(INTAKE_DEPTH));

  // Both ports may want the next cycle, and they take turns
  assign want0             = take_ok_next[port0_dmarx_frame.func];
  assign want1             = take_ok_next[port1_dmarx_frame.func];

  assign ready0_next       = intake_room_next && want0 && (!want1 || !prefer1_q);
  assign ready1_next       = intake_room_next && want1 && (!want0 || prefer1_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready0_q  <= 1'b0;
      ready1_q  <= 1'b0;
      prefer1_q <= 1'b0;
    end else begin
      ready0_q <= ready0_next;
      ready1_q <= ready1_next;
      if (ready0_q || ready1_q) begin
        prefer1_q <= ready0_q;
      end
    end
  end

  // ===========================================================================
  // Intake head
  // ===========================================================================

  assign intake_disabled = !func_open[intake_frame_q.func];
  assign intake_drop = intake_valid && (intake_disabled || (cap_view[intake_frame_q.func] == '0));

  always_comb begin
    alloc_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (ctx_free[c]) alloc_ctx = CTX_W'(c);
    end
  end

  assign alloc       = intake_valid && !intake_drop && (|ctx_free);
  assign intake_done = alloc || finish_from_intake;

  // ===========================================================================
  // Contexts claimed per function, quiesce and reset
  // ===========================================================================

  // A function claims a context from the take of its frame until the context
  // finishes, or until the intake drops the frame. A frame is taken while its
  // function claims fewer contexts than its cap. Frames of a closed function
  // or of a cap of zero are always taken, to be dropped at the intake head.
  // The quiesce acknowledge waits a cycle after the last context finishes,
  // when its blocks are released, and for a take that a ready has promised.
  logic [NUM_FUNC-1:0][CAP_W-1:0] claimed_q;
  logic [   CAP_W-1:0]            claimed_next[FUNC_SPAN];

  for (genvar f = 0; f < FUNC_SPAN; f++) begin : g_func
    if (f < NUM_FUNC) begin : g_real
      logic up;
      logic down;
      logic promised;

      assign up = take && (take_frame.func == FUNC_W'(f));
      assign down = (finish_from_ctx && (finish_func == FUNC_W'(f))) ||
          (finish_from_intake && (intake_frame_q.func == FUNC_W'(f)));
      assign claimed_next[f] = claimed_q[f] + CAP_W'(up) - CAP_W'(down);
      assign promised = (ready0_next && (port0_dmarx_frame.func == FUNC_W'(f))) ||
          (ready1_next && (port1_dmarx_frame.func == FUNC_W'(f)));
      assign take_ok_next[f] = !func_open[f] || (ctx_cap_q[f] == '0) ||
          (claimed_next[f] < ctx_cap_q[f]);
      assign cap_view[f] = ctx_cap_q[f];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          claimed_q[f]             <= '0;
          dmarx_port_func_ready[f] <= 1'b0;
          dmarx_cfg_quiesce_ack[f] <= 1'b0;
          dmarx_cfg_reset_ack[f]   <= 1'b0;
        end else begin
          claimed_q[f] <= claimed_next[f];
          dmarx_port_func_ready[f] <= take_ok_next[f];
          dmarx_cfg_quiesce_ack[f] <= cfg_func_ctrl.quiesce_req[f] && (claimed_q[f] == '0) &&
              (claimed_next[f] == '0) && !promised;
          dmarx_cfg_reset_ack[f] <= cfg_func_ctrl.reset_req[f];
        end
      end
    end else begin : g_pad
      assign claimed_next[f] = '0;
      assign take_ok_next[f] = 1'b1;
      assign cap_view[f]     = '0;
    end
  end

endmodule
