// =============================================================================
// tb_hep_regs.sv : register header against the RTL package
// =============================================================================

module tb_hep_regs;
  import hep_pkg::*;

  import "DPI-C" function int hep_header_value(
    input string name,
    output longint unsigned value
  );

  // The simulator hook starts the instance dut from a random state. The
  // package has no logic, so a reset synchronizer stands in for it.
  logic clk = 1'b0;
  logic rst_sync_n;

  hep_reset_sync dut (
      .clk         (clk),
      .rst_n       (1'b0),
      .rst_sync_n_o(rst_sync_n),
      .rst_ready_o ()
  );

  int errors = 0;
  int checks = 0;

  function automatic void expect_value(string name, longint unsigned rtl_value);
    longint unsigned header_value;
    checks++;
    if (hep_header_value(name, header_value) == 0) begin
      $error("%s is missing from the register header", name);
      errors++;
    end else if (header_value != rtl_value) begin
      $error("%s: header %0h, RTL %0h", name, header_value, rtl_value);
      errors++;
    end
  endfunction

  initial begin
    expect_value("HEP_PF_GLOBAL", 64'(PF_GLOBAL_BASE));
    expect_value("HEP_PF_MAILBOX", 64'(PF_MAILBOX_BASE));
    expect_value("HEP_PF_XLATE", 64'(PF_XLATE_BASE));
    expect_value("HEP_PF_INVAL", 64'(PF_INVAL_BASE));
    expect_value("HEP_PF_QUEUE", 64'(PF_QMGR_BASE));
    expect_value("HEP_PF_QMAP", 64'(PF_QMAP_BASE));
    expect_value("HEP_PF_FAULTQ", 64'(PF_FAULTQ_BASE));
    expect_value("HEP_PF_IRQ_MOD", 64'(PF_IRQ_MOD_BASE));
    expect_value("HEP_PF_FLOW", 64'(PF_FLOW_BASE));
    expect_value("HEP_PF_INSTMAP", 64'(PF_INSTMAP_BASE));
    expect_value("HEP_PF_DEFACT", 64'(PF_DEFACT_BASE));
    expect_value("HEP_PF_ACL", 64'(PF_ACL_BASE));
    expect_value("HEP_PF_STATS", 64'(PF_STATS_BASE));
    expect_value("HEP_PF_CPL", 64'(PF_CPL_BASE));
    expect_value("HEP_PF_DMA_RX", 64'(PF_DMA_RX_BASE));
    expect_value("HEP_PF_DMA_TX", 64'(PF_DMA_TX_BASE));
    expect_value("HEP_PF_PORT0", 64'(PF_PORT0_BASE));
    expect_value("HEP_PF_PORT1", 64'(PF_PORT1_BASE));
    expect_value("HEP_PF_MSIX_TABLE", 64'(PF_MSIX_TABLE));
    expect_value("HEP_PF_MSIX_PBA", 64'(PF_MSIX_PBA));
    expect_value("HEP_VF_MAILBOX", 64'(VF_MAILBOX_BASE));
    expect_value("HEP_VF_FLOW", 64'(VF_FLOW_BASE));
    expect_value("HEP_VF_QUEUE", 64'(VF_QUEUE_BASE));
    expect_value("HEP_VF_IRQ_MOD", 64'(VF_IRQ_MOD_BASE));
    expect_value("HEP_IRQ_MOD_TICK_CYCLES", 64'(hep_irq_pkg::MOD_TICK_CYCLES));
    expect_value("HEP_VF_MSIX_TABLE", 64'(VF_MSIX_TABLE));
    expect_value("HEP_VF_MSIX_PBA", 64'(VF_MSIX_PBA));
    expect_value("HEP_RX_BASE", 64'(QREG_RX_BASE));
    expect_value("HEP_RX_CTRL", 64'(QREG_RX_CTRL));
    expect_value("HEP_RX_HEAD", 64'(QREG_RX_HEAD));
    expect_value("HEP_RX_TAIL", 64'(QREG_RX_TAIL));
    expect_value("HEP_TX_BASE", 64'(QREG_TX_BASE));
    expect_value("HEP_TX_CTRL", 64'(QREG_TX_CTRL));
    expect_value("HEP_TX_HEAD", 64'(QREG_TX_HEAD));
    expect_value("HEP_TX_TAIL", 64'(QREG_TX_TAIL));
    expect_value("HEP_QUEUE_STRIDE", 64'(QREG_BLOCK_BYTES));
    expect_value("HEP_NUM_VF", 64'(NUM_VF));
    expect_value("HEP_NUM_QUEUE_PAIRS", 64'(NUM_QUEUE_PAIRS));
    expect_value("HEP_PF_VECTORS", 64'(PF_VECTORS));
    expect_value("HEP_VF_VECTORS", 64'(VF_VECTORS));
    expect_value("HEP_NUM_COUNTERS", 64'(NUM_COUNTERS));
    expect_value("HEP_PF_BAR0_SIZE", 64'(1) << PF_BAR0_SIZE_LOG);
    expect_value("HEP_VF_BAR0_SIZE", 64'(1) << VF_BAR0_SIZE_LOG);

    // A misspelt name must be reported, or the check above could not fail
    begin
      longint unsigned unused_value;
      checks++;
      if (hep_header_value("HEP_NO_SUCH_REGISTER", unused_value) != 0) begin
        $error("lookup of an unknown name succeeded");
        errors++;
      end
    end

    $display("regs: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 30) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
