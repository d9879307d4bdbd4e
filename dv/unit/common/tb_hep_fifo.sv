// =============================================================================
// tb_hep_fifo.sv : random push and pop against a reference queue
// =============================================================================

module tb_hep_fifo #(
  parameter int unsigned WIDTH   = 16,
  parameter int unsigned DEPTH   = 5,
  parameter bit          USE_RAM = 1'b0,
  parameter int unsigned CYCLES  = 20000
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned PHASE = (DEPTH * 4 > 500) ? DEPTH * 4 : 500;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Drawn with $urandom rather than randomize(), because Verilator sends each
  // randomize() call to an SMT solver and the loop then ran for minutes.
  class fifo_cycle;
    int unsigned             push_percent;
    int unsigned             pop_percent;
    bit                      push;
    bit                      pop;
    bit                      reset;
    bit                      clear;
    logic        [WIDTH-1:0] data;

    // Reset 1 in 3000, clear 1 in 400
    function void draw();
      push  = ($urandom_range(99) < push_percent);
      pop   = ($urandom_range(99) < pop_percent);
      reset = ($urandom_range(2999) == 0);
      clear = ($urandom_range(399) == 0);
      data  = '0;
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        data = (data << 32) | WIDTH'($urandom());
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                   clk;
  logic                   rst_n;
  logic                   clear;
  logic                   push_valid;
  logic                   push_ready;
  logic [      WIDTH-1:0] push_data;
  logic                   pop_valid;
  logic                   pop_ready;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  hep_fifo #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .USE_RAM(USE_RAM)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear),
    .push_valid_i(push_valid),
    .push_ready_o(push_ready),
    .push_data_i (push_data),
    .pop_valid_o (pop_valid),
    .pop_ready_i (pop_ready),
    .pop_data_o  (pop_data),
    .count_o     (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference and checks
  // ---------------------------------------------------------------------------

  logic        [WIDTH-1:0] expected           [$];
  int unsigned             errors;
  int unsigned             pops;
  int unsigned             full_cycles;
  int unsigned             empty_cycles;
  int unsigned             resets;
  int unsigned             clears;
  int unsigned             first_cycle_offers;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // Sample just before the edge that completes each handshake
  task automatic observe(bit first_cycle);
    logic [WIDTH-1:0] front;
    check(count == COUNT_WIDTH'(expected.size()), $sformatf(
          "count %0d, expected %0d", count, expected.size()));
    // The ready is a flop, still low in the first cycle after reset
    check(push_ready == (!first_cycle && !clear && expected.size() < DEPTH), $sformatf(
          "push_ready %b with %0d entries, clear %b, first cycle %b", push_ready,
          expected.size(), clear, first_cycle));
    check(pop_valid == (!clear && expected.size() != 0), $sformatf(
          "pop_valid %b with %0d entries, clear %b", pop_valid, expected.size(), clear));
    if (pop_valid && pop_ready) begin
      front = expected.pop_front();
      check(pop_data === front, $sformatf("pop data %h, expected %h", pop_data, front));
      pops++;
    end
    if (push_valid && push_ready) begin
      expected.push_back(push_data);
    end
    if (push_valid && first_cycle) begin
      first_cycle_offers++;
    end
    if (expected.size() == DEPTH) full_cycles++;
    if (expected.size() == 0) empty_cycles++;

    // Entries are dropped at the edge that ends the clear
    if (clear) begin
      if (expected.size() != 0) clears++;
      expected.delete();
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n      = 1'b0;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    repeat (cycles) @(negedge clk);
    check(!push_ready && !pop_valid && count == '0, "ports open during reset");
    expected.delete();
    rst_n = 1'b1;
    resets++;
  endtask

  initial begin
    automatic fifo_cycle   stimulus = new();
    automatic bit          first_cycle;
    automatic int unsigned limit = (DEPTH * 2 < 50) ? 50 : DEPTH * 2;

    errors             = 0;
    pops               = 0;
    full_cycles        = 0;
    empty_cycles       = 0;
    resets             = 0;
    clears             = 0;
    first_cycle_offers = 0;
    clear              = 1'b0;
    push_valid         = 1'b0;
    pop_ready          = 1'b0;
    push_data          = '0;
    rst_n              = 1'b0;
    apply_reset(3);
    first_cycle = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // Phases lean towards full, towards empty, or balance
      case ((cycle / PHASE) % 3)
        0: begin
          stimulus.push_percent = 80;
          stimulus.pop_percent  = 30;
        end
        1: begin
          stimulus.push_percent = 30;
          stimulus.pop_percent  = 80;
        end
        default: begin
          stimulus.push_percent = 90;
          stimulus.pop_percent  = 90;
        end
      endcase
      stimulus.draw();

      // A held push keeps its data until accepted
      if (!(push_valid && !push_ready)) begin
        push_valid = stimulus.push;
        push_data  = stimulus.data;
      end
      pop_ready = stimulus.pop;
      clear     = stimulus.clear;

      #4;
      observe(first_cycle);
      first_cycle = 1'b0;
      @(negedge clk);

      if (stimulus.reset || cycle == CYCLES / 2) begin
        clear = 1'b0;
        apply_reset(1 + cycle % 3);
        first_cycle = 1'b1;
        push_valid  = 1'b0;
      end

      if (expected.size() > limit) begin
        check(1'b0, "reference queue overflow");
        break;
      end
    end

    $display(
      "pops %0d, full cycles %0d, empty cycles %0d, resets %0d, clears %0d, first-cycle offers %0d",
      pops, full_cycles, empty_cycles, resets, clears, first_cycle_offers);
    if (errors == 0 && pops > CYCLES / 4 && full_cycles > 0 && empty_cycles > 0 &&
        resets > 1 && clears > 1 && first_cycle_offers > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
