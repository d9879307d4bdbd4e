// =============================================================================
// tb_hep_reset_sync.sv : asynchronous assertion and two-edge release of the synchronizer
// =============================================================================

module tb_hep_reset_sync #(
  parameter int unsigned ROUNDS = 200
);

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  class reset_round;
    rand int unsigned assert_delay;
    rand int unsigned hold_time;

    constraint c_assert {assert_delay inside {[1 : 49]};}
    constraint c_hold {hold_time inside {[1 : 49]};}
  endclass

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic rst_ready;

  hep_reset_sync dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .rst_sync_n_o(rst_sync_n),
    .rst_ready_o (rst_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int unsigned errors;
  int unsigned checks;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  initial begin
    automatic reset_round stimulus = new();

    errors = 0;
    checks = 0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      if (!stimulus.randomize()) begin
        check(1'b0, "randomize failed");
      end

      // Release off the clock edge, then count rising edges
      #(stimulus.hold_time % 10 + 1);
      rst_n = 1'b1;
      @(posedge clk);
      #1 check(!rst_sync_n, "released after one edge");
      check(!rst_ready, "ready after one edge");
      @(posedge clk);
      #1 check(rst_sync_n, "not released after two edges");
      check(rst_ready, "ready not with the release");
      repeat (stimulus.hold_time % 4) @(posedge clk);
      #1 check(rst_sync_n, "dropped without reset");
      check(rst_ready, "ready dropped without reset");

      // Assertion takes effect well before the next clock edge
      @(posedge clk);
      #(1 + stimulus.assert_delay % 3);
      rst_n = 1'b0;
      #1 check(!rst_sync_n, "assertion waited for the clock");
      check(!rst_ready, "ready stayed up in reset");
      repeat (stimulus.hold_time % 3) @(posedge clk);
    end

    if (errors == 0 && checks >= ROUNDS * 8) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
