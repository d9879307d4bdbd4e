// =============================================================================
// tb_hep.sv : top-level testbench of hep_top
// =============================================================================

`timescale 1ps / 1ps

module tb_hep;
  import hep_pkg::*;
  import hep_env_pkg::*;
  import hep_top_tests_pkg::*;

  parameter bit ACL_EN     = 1;
  parameter bit PAGE_1G_EN = 1;

  // 450 MHz
  localparam int HALF_PERIOD_PS = 1111;

  logic clk = 0;
  always #(HALF_PERIOD_PS) clk = ~clk;

  hep_tb_if tb_if (.clk(clk));

  initial tb_if.rst_n = 0;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  hep_top #(
      .ACL_EN    (ACL_EN),
      .PAGE_1G_EN(PAGE_1G_EN)
  ) dut (
      .clk                    (clk),
      .rst_n                  (tb_if.rst_n),
      .pcie_rx_data           (tb_if.pcie_rx_data),
      .pcie_rx_sop            (tb_if.pcie_rx_sop),
      .pcie_rx_eop            (tb_if.pcie_rx_eop),
      .pcie_rx_eop_dw         (tb_if.pcie_rx_eop_dw),
      .pcie_rx_valid          (tb_if.pcie_rx_valid),
      .pcie_rx_ready          (tb_if.pcie_rx_ready),
      .pcie_np_credit_return  (tb_if.pcie_np_credit_return),
      .pcie_tx_data           (tb_if.pcie_tx_data),
      .pcie_tx_sop            (tb_if.pcie_tx_sop),
      .pcie_tx_eop            (tb_if.pcie_tx_eop),
      .pcie_tx_eop_dw         (tb_if.pcie_tx_eop_dw),
      .pcie_tx_valid          (tb_if.pcie_tx_valid),
      .pcie_tx_ready          (tb_if.pcie_tx_ready),
      .mac0_rx_tdata          (tb_if.mac_rx_tdata[0]),
      .mac0_rx_tkeep          (tb_if.mac_rx_tkeep[0]),
      .mac0_rx_tvalid         (tb_if.mac_rx_tvalid[0]),
      .mac0_rx_tlast          (tb_if.mac_rx_tlast[0]),
      .mac0_rx_tuser          (tb_if.mac_rx_tuser[0]),
      .mac0_tx_tdata          (tb_if.mac_tx_tdata[0]),
      .mac0_tx_tkeep          (tb_if.mac_tx_tkeep[0]),
      .mac0_tx_tvalid         (tb_if.mac_tx_tvalid[0]),
      .mac0_tx_tlast          (tb_if.mac_tx_tlast[0]),
      .mac0_tx_tuser          (tb_if.mac_tx_tuser[0]),
      .mac0_tx_tready         (tb_if.mac_tx_tready[0]),
      .mac1_rx_tdata          (tb_if.mac_rx_tdata[1]),
      .mac1_rx_tkeep          (tb_if.mac_rx_tkeep[1]),
      .mac1_rx_tvalid         (tb_if.mac_rx_tvalid[1]),
      .mac1_rx_tlast          (tb_if.mac_rx_tlast[1]),
      .mac1_rx_tuser          (tb_if.mac_rx_tuser[1]),
      .mac1_tx_tdata          (tb_if.mac_tx_tdata[1]),
      .mac1_tx_tkeep          (tb_if.mac_tx_tkeep[1]),
      .mac1_tx_tvalid         (tb_if.mac_tx_tvalid[1]),
      .mac1_tx_tlast          (tb_if.mac_tx_tlast[1]),
      .mac1_tx_tuser          (tb_if.mac_tx_tuser[1]),
      .mac1_tx_tready         (tb_if.mac_tx_tready[1]),
      .pcie_tx_ph_limit       (tb_if.pcie_tx_ph_limit),
      .pcie_tx_pd_limit       (tb_if.pcie_tx_pd_limit),
      .pcie_tx_nph_limit      (tb_if.pcie_tx_nph_limit),
      .pcie_tx_npd_limit      (tb_if.pcie_tx_npd_limit),
      .pcie_tx_cplh_limit     (tb_if.pcie_tx_cplh_limit),
      .pcie_tx_cpld_limit     (tb_if.pcie_tx_cpld_limit),
      .pcie_tx_credit_infinite(tb_if.pcie_tx_credit_infinite),
      .pcie_link_up           (tb_if.pcie_link_up),
      .pcie_hot_reset         (tb_if.pcie_hot_reset)
  );

  // ===========================================================================
  // Outputs during reset
  // ===========================================================================

  // Cycles since rst_n was first sampled high, 0 in reset
  int cycles_out_of_reset = 0;
  int cycles_in_reset = 0;

  always @(posedge clk) begin
    if (tb_if.rst_n !== 1'b1) begin
      cycles_out_of_reset <= 0;
      cycles_in_reset <= cycles_in_reset + 1;
    end else begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
      cycles_in_reset <= 0;
    end
  end

  // The first two posedges of a reset may still show the random start state
  always @(negedge clk) begin
    bit quiet_expected;
    quiet_expected = (tb_if.rst_n !== 1'b1 && cycles_in_reset >= 2) ||
                     (tb_if.rst_n === 1'b1 && cycles_out_of_reset == 1);
    if (quiet_expected && (tb_if.pcie_rx_ready !== 1'b0 || tb_if.pcie_tx_valid !== 1'b0 ||
                           tb_if.mac_tx_tvalid[0] !== 1'b0 || tb_if.mac_tx_tvalid[1] !== 1'b0))
      hep_check::fail($sformatf("ready or valid not low %0d cycles into reset or %0d after it",
                                cycles_in_reset, cycles_out_of_reset));
    // Outputs are released by the second edge after rst_n rises
    if (tb_if.rst_n === 1'b1 && cycles_out_of_reset >= 2 && tb_if.pcie_rx_ready !== 1'b1)
      hep_check::fail($sformatf("pcie_rx_ready not high %0d cycles after reset",
                                cycles_out_of_reset));
  end

  // ===========================================================================
  // Test selection and watchdog
  // ===========================================================================

  hep_env       env;
  hep_top_tests tests;
  string        test_name;
  longint       watchdog_cycles = 400000;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "enum_basic";
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    env = new(tb_if, ACL_EN, PAGE_1G_EN);
    env.start();
    tests = new(env);
    tests.run(test_name);
    tests.coverage.report();
    hep_check::close(test_name);
    $finish;
  end

  initial begin
    repeat (watchdog_cycles) @(posedge clk);
    hep_check::fail($sformatf("watchdog: %s still running after %0d cycles", test_name,
                              watchdog_cycles));
    hep_check::close(test_name);
    $finish;
  end

endmodule
