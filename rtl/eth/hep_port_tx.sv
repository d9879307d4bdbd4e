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

  // ===========================================================================
  // Owner, switched only between frames
  // ===========================================================================

  owner_e     owner_q;
  logic       select_peer;
  logic       select_host;
  logic       load;
  logic       take_peer;
  logic       take_host;
  axis_beat_t beat;

  // Forwarded frames have strict priority over host frames
  assign select_peer = (owner_q == OWNER_PEER) || ((owner_q == OWNER_NONE) && peer_port_fwd_valid);
  assign select_host = (owner_q == OWNER_HOST) ||
      ((owner_q == OWNER_NONE) && !peer_port_fwd_valid && dmatx_port_valid);
  assign load = !mac_tx_tvalid || mac_tx_tready;

  assign port_peer_fwd_ready = load && select_peer;
  assign port_dmatx_ready = load && select_host;
  assign take_peer = peer_port_fwd_valid && port_peer_fwd_ready;
  assign take_host = dmatx_port_valid && port_dmatx_ready;
  assign beat = select_peer ? peer_port_fwd_beat : dmatx_port_beat;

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
