// =============================================================================
// hep_top_gates.sv : hep_top shell around the gate netlist
// =============================================================================

`ifndef HEP_NETLIST_ACL_EN
`define HEP_NETLIST_ACL_EN 1
`endif
`ifndef HEP_NETLIST_PAGE_1G_EN
`define HEP_NETLIST_PAGE_1G_EN 1
`endif

// The netlist's module is renamed to hep_top_netlist when its file list is
// written, so that testbenches which set hep_top's parameters can take it
module hep_top
  import hep_pkg::*;
#(
    parameter bit ACL_EN = 1,
    parameter bit PAGE_1G_EN = 1,
    parameter logic [15:0] VENDOR_ID = VENDOR_ID_DEFAULT,
    parameter logic [15:0] PF_DEVICE_ID = PF_DEVICE_ID_DEFAULT,
    parameter logic [15:0] VF_DEVICE_ID = VF_DEVICE_ID_DEFAULT
) (
    input  logic clk,
    input  logic rst_n,
    input  logic [DATA_W-1:0] pcie_rx_data,
    input  logic pcie_rx_sop,
    input  logic pcie_rx_eop,
    input  logic [DW_INDEX_W-1:0] pcie_rx_eop_dw,
    input  logic pcie_rx_valid,
    output logic pcie_rx_ready,
    output logic pcie_np_credit_return,
    output logic [DATA_W-1:0] pcie_tx_data,
    output logic pcie_tx_sop,
    output logic pcie_tx_eop,
    output logic [DW_INDEX_W-1:0] pcie_tx_eop_dw,
    output logic pcie_tx_valid,
    input  logic pcie_tx_ready,
    input  logic [DATA_W-1:0] mac0_rx_tdata,
    input  logic [BEAT_BYTES-1:0] mac0_rx_tkeep,
    input  logic mac0_rx_tvalid,
    input  logic mac0_rx_tlast,
    input  logic [MAC_RX_USER_W-1:0] mac0_rx_tuser,
    output logic [DATA_W-1:0] mac0_tx_tdata,
    output logic [BEAT_BYTES-1:0] mac0_tx_tkeep,
    output logic mac0_tx_tvalid,
    output logic mac0_tx_tlast,
    output logic mac0_tx_tuser,
    input  logic mac0_tx_tready,
    input  logic [DATA_W-1:0] mac1_rx_tdata,
    input  logic [BEAT_BYTES-1:0] mac1_rx_tkeep,
    input  logic mac1_rx_tvalid,
    input  logic mac1_rx_tlast,
    input  logic [MAC_RX_USER_W-1:0] mac1_rx_tuser,
    output logic [DATA_W-1:0] mac1_tx_tdata,
    output logic [BEAT_BYTES-1:0] mac1_tx_tkeep,
    output logic mac1_tx_tvalid,
    output logic mac1_tx_tlast,
    output logic mac1_tx_tuser,
    input  logic mac1_tx_tready,
    input  logic [HDR_CREDIT_W-1:0] pcie_tx_ph_limit,
    input  logic [DATA_CREDIT_W-1:0] pcie_tx_pd_limit,
    input  logic [HDR_CREDIT_W-1:0] pcie_tx_nph_limit,
    input  logic [DATA_CREDIT_W-1:0] pcie_tx_npd_limit,
    input  logic [HDR_CREDIT_W-1:0] pcie_tx_cplh_limit,
    input  logic [DATA_CREDIT_W-1:0] pcie_tx_cpld_limit,
    input  logic [5:0] pcie_tx_credit_infinite,
    input  logic pcie_link_up,
    input  logic pcie_hot_reset
);

  // A netlist holds the parameter values it was built with
  initial begin
    if (ACL_EN != `HEP_NETLIST_ACL_EN || PAGE_1G_EN != `HEP_NETLIST_PAGE_1G_EN ||
        VENDOR_ID != VENDOR_ID_DEFAULT || PF_DEVICE_ID != PF_DEVICE_ID_DEFAULT ||
        VF_DEVICE_ID != VF_DEVICE_ID_DEFAULT)
      $fatal(1, "hep_top_gates: parameters differ from those of the netlist");
  end

  hep_top_netlist u_netlist (.*);

endmodule
