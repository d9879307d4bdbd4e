// =============================================================================
// tb_hep_ram_sp.sv : random reads and writes against a reference array
// =============================================================================

module tb_hep_ram_sp #(
  parameter int unsigned DEPTH  = 100,
  parameter int unsigned WIDTH  = 24,
  parameter int unsigned CYCLES = 20000
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned RECENT = 16;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_READ,
    OP_WRITE
  } op_e;

  class ram_cycle;
    rand op_e                     op;
    rand bit                      recent;
    rand int unsigned             slot;
    rand int unsigned             addr;
    rand logic        [WIDTH-1:0] data;

    constraint c_op {
      op dist {
        OP_IDLE  := 1,
        OP_READ  := 4,
        OP_WRITE := 3
      };
    }
    constraint c_recent {
      recent dist {
        1'b1 := 1,
        1'b0 := 1
      };
    }
    constraint c_slot {slot < RECENT;}
    constraint c_addr {addr < DEPTH;}
  endclass

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                  clk;
  logic                  req;
  logic                  write;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] write_data;
  logic [     WIDTH-1:0] read_data;

  hep_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) dut (
    .clk         (clk),
    .req_i       (req),
    .write_i     (write),
    .addr_i      (addr),
    .write_data_i(write_data),
    .read_data_o (read_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference and checks
  // ---------------------------------------------------------------------------

  logic        [WIDTH-1:0] reference  [ DEPTH];
  bit                      written    [ DEPTH];
  int unsigned             recent_addr[RECENT];
  int unsigned             errors;
  int unsigned             checks;

  initial begin
    automatic ram_cycle                stimulus = new();
    automatic bit                      expect_read = 1'b0;
    automatic logic        [WIDTH-1:0] expected = '0;
    automatic int unsigned             target;

    errors = 0;
    checks = 0;
    foreach (recent_addr[index]) recent_addr[index] = index % DEPTH;
    req        = 1'b0;
    write      = 1'b0;
    addr       = '0;
    write_data = '0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expect_read) begin
        checks++;
        if (read_data !== expected) begin
          errors++;
          $error("read data %h, expected %h", read_data, expected);
        end
      end

      if (!stimulus.randomize()) begin
        errors++;
        $error("randomize failed");
      end
      target      = stimulus.recent ? recent_addr[stimulus.slot] : stimulus.addr;
      req         = (stimulus.op != OP_IDLE);
      write       = (stimulus.op == OP_WRITE);
      addr        = ADDR_WIDTH'(target);
      write_data  = stimulus.data;
      expect_read = (stimulus.op == OP_READ) && written[target];
      expected    = reference[target];

      if (stimulus.op == OP_WRITE) begin
        reference[target]         = stimulus.data;
        written[target]           = 1'b1;
        recent_addr[cycle%RECENT] = target;
      end
    end

    $display("checked reads %0d", checks);
    if (errors == 0 && checks > CYCLES / 5) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
