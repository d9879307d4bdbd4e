// =============================================================================
// tb_hep_cocotb.sv : hep_top with clock and MAC tie-offs for cocotb
// =============================================================================

`timescale 1ps / 1ps

module tb_hep_cocotb;
  import hep_pkg::*;

  parameter bit ACL_EN     = 1;
  parameter bit PAGE_1G_EN = 1;

  // 450 MHz
  localparam int HALF_PERIOD_PS = 1111;

  logic clk = 0;
  always #(HALF_PERIOD_PS) clk = ~clk;

  // ===========================================================================
  // Signals driven and sampled by the cocotb adapter
  // ===========================================================================

  logic                     rst_n;
  logic [DATA_W-1:0]        pcie_rx_data;
  logic                     pcie_rx_sop;
  logic                     pcie_rx_eop;
  logic [DW_INDEX_W-1:0]    pcie_rx_eop_dw;
  logic                     pcie_rx_valid;
  logic                     pcie_rx_ready;
  logic                     pcie_np_credit_return;
  logic [DATA_W-1:0]        pcie_tx_data;
  logic                     pcie_tx_sop;
  logic                     pcie_tx_eop;
  logic [DW_INDEX_W-1:0]    pcie_tx_eop_dw;
  logic                     pcie_tx_valid;
  logic                     pcie_tx_ready;
  logic [HDR_CREDIT_W-1:0]  pcie_tx_ph_limit;
  logic [DATA_CREDIT_W-1:0] pcie_tx_pd_limit;
  logic [HDR_CREDIT_W-1:0]  pcie_tx_nph_limit;
  logic [DATA_CREDIT_W-1:0] pcie_tx_npd_limit;
  logic [HDR_CREDIT_W-1:0]  pcie_tx_cplh_limit;
  logic [DATA_CREDIT_W-1:0] pcie_tx_cpld_limit;
  logic [5:0]               pcie_tx_credit_infinite;
  logic                     pcie_link_up;
  logic                     pcie_hot_reset;

  // ===========================================================================
  // Idle Ethernet ports
  // ===========================================================================

  logic [1:0] mac_tx_tvalid;
  logic [1:0] mac_tx_tlast;
  logic [1:0] mac_tx_tuser;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  hep_top #(
      .ACL_EN    (ACL_EN),
      .PAGE_1G_EN(PAGE_1G_EN)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pcie_rx_data           (pcie_rx_data),
      .pcie_rx_sop            (pcie_rx_sop),
      .pcie_rx_eop            (pcie_rx_eop),
      .pcie_rx_eop_dw         (pcie_rx_eop_dw),
      .pcie_rx_valid          (pcie_rx_valid),
      .pcie_rx_ready          (pcie_rx_ready),
      .pcie_np_credit_return  (pcie_np_credit_return),
      .pcie_tx_data           (pcie_tx_data),
      .pcie_tx_sop            (pcie_tx_sop),
      .pcie_tx_eop            (pcie_tx_eop),
      .pcie_tx_eop_dw         (pcie_tx_eop_dw),
      .pcie_tx_valid          (pcie_tx_valid),
      .pcie_tx_ready          (pcie_tx_ready),
      .mac0_rx_tdata          ('0),
      .mac0_rx_tkeep          ('0),
      .mac0_rx_tvalid         (1'b0),
      .mac0_rx_tlast          (1'b0),
      .mac0_rx_tuser          ('0),
      .mac0_tx_tdata          (),
      .mac0_tx_tkeep          (),
      .mac0_tx_tvalid         (mac_tx_tvalid[0]),
      .mac0_tx_tlast          (mac_tx_tlast[0]),
      .mac0_tx_tuser          (mac_tx_tuser[0]),
      .mac0_tx_tready         (1'b1),
      .mac1_rx_tdata          ('0),
      .mac1_rx_tkeep          ('0),
      .mac1_rx_tvalid         (1'b0),
      .mac1_rx_tlast          (1'b0),
      .mac1_rx_tuser          ('0),
      .mac1_tx_tdata          (),
      .mac1_tx_tkeep          (),
      .mac1_tx_tvalid         (mac_tx_tvalid[1]),
      .mac1_tx_tlast          (mac_tx_tlast[1]),
      .mac1_tx_tuser          (mac_tx_tuser[1]),
      .mac1_tx_tready         (1'b1),
      .pcie_tx_ph_limit       (pcie_tx_ph_limit),
      .pcie_tx_pd_limit       (pcie_tx_pd_limit),
      .pcie_tx_nph_limit      (pcie_tx_nph_limit),
      .pcie_tx_npd_limit      (pcie_tx_npd_limit),
      .pcie_tx_cplh_limit     (pcie_tx_cplh_limit),
      .pcie_tx_cpld_limit     (pcie_tx_cpld_limit),
      .pcie_tx_credit_infinite(pcie_tx_credit_infinite),
      .pcie_link_up           (pcie_link_up),
      .pcie_hot_reset         (pcie_hot_reset)
  );

endmodule
