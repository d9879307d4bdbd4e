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

  // Drawn with $urandom rather than randomize(), because Verilator sends each
  // randomize() call to an SMT solver and the loop then ran for minutes.
  class ram_cycle;
    op_e                     op;
    bit                      recent;
    int unsigned             slot;
    int unsigned             addr;
    logic        [WIDTH-1:0] data;

    // Weights IDLE 1, READ 4, WRITE 3
    function void draw();
      int unsigned weight;
      weight = $urandom_range(7);
      op     = (weight == 0) ? OP_IDLE : (weight < 5) ? OP_READ : OP_WRITE;
      recent = 1'($urandom_range(1));
      slot   = $urandom_range(RECENT - 1);
      addr   = $urandom_range(DEPTH - 1);
      data   = '0;
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        data = (data << 32) | WIDTH'($urandom());
      end
    endfunction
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

      stimulus.draw();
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
