// =============================================================================
// hep_port_tx.sv : MAC TX mux of forwarded and host frames
// =============================================================================

module hep_port_tx
  import hep_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        peer_port_fwd_valid,
  input  axis_beat_t                  peer_port_fwd_beat,
  output logic                        port_peer_fwd_ready,
  input  logic                        dmatx_port_valid,
  input  axis_beat_t                  dmatx_port_beat,
  output logic                        port_dmatx_ready,
  output logic       [    DATA_W-1:0] mac_tx_tdata,
  output logic       [BEAT_BYTES-1:0] mac_tx_tkeep,
  output logic                        mac_tx_tvalid,
  output logic                        mac_tx_tlast,
  output logic                        mac_tx_tuser,
  input  logic                        mac_tx_tready
);

  typedef enum logic [1:0] {
    OWNER_NONE = 2'd0,
    OWNER_PEER = 2'd1,
    OWNER_HOST = 2'd2
  } owner_e;

  owner_e           owner_q;
  logic             select_peer;
  logic             select_host;
  logic             load;
  logic             take_peer;
  logic             take_host;
  axis_beat_t       beat;

  // ===========================================================================
  // Input FIFOs
  // ===========================================================================
  // Each input enters through a two-entry FIFO, so that its ready output
  // comes from the FIFO's ready flop and not from the other input's valid or
  // the MAC's ready. Two entries keep one beat per cycle, so a frame keeps its
  // beats unbroken.

  logic       peer_valid;
  axis_beat_t peer_beat;
  logic       host_valid;
  axis_beat_t host_beat;

  hep_fifo #(
    .WIDTH($bits(axis_beat_t)),
    .DEPTH(2)
  ) u_peer_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(peer_port_fwd_valid),
    .push_ready_o(port_peer_fwd_ready),
    .push_data_i (peer_port_fwd_beat),
    .pop_valid_o (peer_valid),
    .pop_ready_i (take_peer),
    .pop_data_o  (peer_beat),
    .count_o     ()
  );

  hep_fifo #(
    .WIDTH($bits(axis_beat_t)),
    .DEPTH(2)
  ) u_host_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(dmatx_port_valid),
    .push_ready_o(port_dmatx_ready),
    .push_data_i (dmatx_port_beat),
    .pop_valid_o (host_valid),
    .pop_ready_i (take_host),
    .pop_data_o  (host_beat),
    .count_o     ()
  );

  // ===========================================================================
  // Owner, switched only between frames
  // ===========================================================================

  // Forwarded frames have strict priority over host frames
  assign select_peer = (owner_q == OWNER_PEER) || ((owner_q == OWNER_NONE) && peer_valid);
  assign select_host = (owner_q == OWNER_HOST) ||
      ((owner_q == OWNER_NONE) && !peer_valid && host_valid);
  assign load = !mac_tx_tvalid || mac_tx_tready;

  assign take_peer = peer_valid && load && select_peer;
  assign take_host = host_valid && load && select_host;
  assign beat = select_peer ? peer_beat : host_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= OWNER_NONE;
    end else if (take_peer || take_host) begin
      owner_q <= beat.last ? OWNER_NONE : (take_peer ? OWNER_PEER : OWNER_HOST);
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_tx_tvalid <= 1'b0;
    end else if (load) begin
      mac_tx_tvalid <= take_peer || take_host;
    end
  end

  always_ff @(posedge clk) begin
    if (take_peer || take_host) begin
      mac_tx_tdata <= beat.data;
      mac_tx_tkeep <= beat.keep;
      mac_tx_tlast <= beat.last;
    end
  end

  // Frames are sent only when complete, so abort is never raised
  assign mac_tx_tuser = 1'b0;

  logic unused_user;
  assign unused_user = beat.user;

endmodule
