// =============================================================================
// tb_gate_reset.sv : known control outputs after reset from X
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset;
  import hep_pkg::*;

  parameter bit ACL_EN     = 1;
  parameter bit PAGE_1G_EN = 1;

  localparam int HALF_PERIOD_PS = 1111;

  int reset_cycles = 16;
  int check_cycles = 256;

  logic clk = 0;
  always #(HALF_PERIOD_PS) clk = ~clk;

  hep_tb_if tb_if (.clk(clk));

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
  // Idle inputs
  // ===========================================================================

  initial begin
    tb_if.rst_n                   = 0;
    tb_if.pcie_rx_data            = '0;
    tb_if.pcie_rx_sop             = 0;
    tb_if.pcie_rx_eop             = 0;
    tb_if.pcie_rx_eop_dw          = '0;
    tb_if.pcie_rx_valid           = 0;
    tb_if.pcie_tx_ready           = 1;
    tb_if.pcie_tx_ph_limit        = '0;
    tb_if.pcie_tx_pd_limit        = '0;
    tb_if.pcie_tx_nph_limit       = '0;
    tb_if.pcie_tx_npd_limit       = '0;
    tb_if.pcie_tx_cplh_limit      = '0;
    tb_if.pcie_tx_cpld_limit      = '0;
    tb_if.pcie_tx_credit_infinite = '1;
    tb_if.pcie_link_up            = 0;
    tb_if.pcie_hot_reset          = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      tb_if.mac_rx_tdata[p]  = '0;
      tb_if.mac_rx_tkeep[p]  = '0;
      tb_if.mac_rx_tvalid[p] = 0;
      tb_if.mac_rx_tlast[p]  = 0;
      tb_if.mac_rx_tuser[p]  = '0;
      tb_if.mac_tx_tready[p] = 1;
    end
  end

  // ===========================================================================
  // Outputs after reset
  // ===========================================================================

  // Control outputs must be 0 or 1 in every checked cycle. Framing outputs are
  // read only while their valid is high, so an unknown one is listed and does
  // not fail the run.
  int    control_unknown[string];
  int    framing_unknown[string];

  function automatic void sample(string name, logic [DATA_W-1:0] value, bit control);
    if (!$isunknown(value)) return;
    if (control) control_unknown[name] = control_unknown.exists(name) ? control_unknown[name] + 1 : 1;
    else framing_unknown[name] = framing_unknown.exists(name) ? framing_unknown[name] + 1 : 1;
  endfunction

  task automatic sample_outputs();
    sample("pcie_rx_ready", DATA_W'(tb_if.pcie_rx_ready), 1);
    sample("pcie_np_credit_return", DATA_W'(tb_if.pcie_np_credit_return), 1);
    sample("pcie_tx_valid", DATA_W'(tb_if.pcie_tx_valid), 1);
    sample("mac0_tx_tvalid", DATA_W'(tb_if.mac_tx_tvalid[0]), 1);
    sample("mac1_tx_tvalid", DATA_W'(tb_if.mac_tx_tvalid[1]), 1);
    sample("pcie_tx_sop", DATA_W'(tb_if.pcie_tx_sop), 0);
    sample("pcie_tx_eop", DATA_W'(tb_if.pcie_tx_eop), 0);
    sample("pcie_tx_eop_dw", DATA_W'(tb_if.pcie_tx_eop_dw), 0);
    sample("pcie_tx_data", tb_if.pcie_tx_data, 0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      sample($sformatf("mac%0d_tx_tkeep", p), DATA_W'(tb_if.mac_tx_tkeep[p]), 0);
      sample($sformatf("mac%0d_tx_tlast", p), DATA_W'(tb_if.mac_tx_tlast[p]), 0);
      sample($sformatf("mac%0d_tx_tuser", p), DATA_W'(tb_if.mac_tx_tuser[p]), 0);
      sample($sformatf("mac%0d_tx_tdata", p), tb_if.mac_tx_tdata[p], 0);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    void'($value$plusargs("CHECK_CYCLES=%d", check_cycles));

    repeat (reset_cycles) @(negedge clk);
    tb_if.rst_n = 1;
    tb_if.pcie_link_up = 1;
    $display("reset released at cycle %0d", tb_if.cycle);

    // The reset synchronizer holds the design two edges longer
    repeat (2) @(negedge clk);
    repeat (check_cycles) begin
      @(negedge clk);
      sample_outputs();
    end

    foreach (framing_unknown[name])
      $display("framing output %s unknown in %0d of %0d cycles", name, framing_unknown[name],
               check_cycles);
    foreach (control_unknown[name])
      $display("control output %s unknown in %0d of %0d cycles", name, control_unknown[name],
               check_cycles);
    if (control_unknown.size() == 0) begin
      $display("control outputs known in all %0d cycles after reset", check_cycles);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d control outputs unknown after reset", control_unknown.size());
    end
    $finish;
  end

endmodule
