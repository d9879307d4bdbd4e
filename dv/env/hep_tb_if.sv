// =============================================================================
// hep_tb_if.sv : testbench bundle of the hep_top ports
// =============================================================================

interface hep_tb_if (
    input logic clk
);
  import hep_pkg::*;

  logic                      rst_n;

  // PCIe transaction-layer stream
  logic [DATA_W-1:0]         pcie_rx_data;
  logic                      pcie_rx_sop;
  logic                      pcie_rx_eop;
  logic [DW_INDEX_W-1:0]     pcie_rx_eop_dw;
  logic                      pcie_rx_valid;
  logic                      pcie_rx_ready;
  logic                      pcie_np_credit_return;
  logic [DATA_W-1:0]         pcie_tx_data;
  logic                      pcie_tx_sop;
  logic                      pcie_tx_eop;
  logic [DW_INDEX_W-1:0]     pcie_tx_eop_dw;
  logic                      pcie_tx_valid;
  logic                      pcie_tx_ready;

  // PCIe link
  logic [HDR_CREDIT_W-1:0]   pcie_tx_ph_limit;
  logic [DATA_CREDIT_W-1:0]  pcie_tx_pd_limit;
  logic [HDR_CREDIT_W-1:0]   pcie_tx_nph_limit;
  logic [DATA_CREDIT_W-1:0]  pcie_tx_npd_limit;
  logic [HDR_CREDIT_W-1:0]   pcie_tx_cplh_limit;
  logic [DATA_CREDIT_W-1:0]  pcie_tx_cpld_limit;
  logic [5:0]                pcie_tx_credit_infinite;
  logic                      pcie_link_up;
  logic                      pcie_hot_reset;

  // MAC streams, index is the port
  logic [DATA_W-1:0]         mac_rx_tdata  [NUM_PORTS];
  logic [BEAT_BYTES-1:0]     mac_rx_tkeep  [NUM_PORTS];
  logic                      mac_rx_tvalid [NUM_PORTS];
  logic                      mac_rx_tlast  [NUM_PORTS];
  logic [MAC_RX_USER_W-1:0]  mac_rx_tuser  [NUM_PORTS];
  logic [DATA_W-1:0]         mac_tx_tdata  [NUM_PORTS];
  logic [BEAT_BYTES-1:0]     mac_tx_tkeep  [NUM_PORTS];
  logic                      mac_tx_tvalid [NUM_PORTS];
  logic                      mac_tx_tlast  [NUM_PORTS];
  logic                      mac_tx_tuser  [NUM_PORTS];
  logic                      mac_tx_tready [NUM_PORTS];

  // Cycle count since time 0, advanced on every rising edge
  longint unsigned           cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

endinterface
