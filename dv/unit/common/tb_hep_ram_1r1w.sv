// =============================================================================
// tb_hep_ram_1r1w.sv : random same-cycle reads and writes against a reference array
// =============================================================================

module tb_hep_ram_1r1w #(
  parameter int unsigned DEPTH  = 100,
  parameter int unsigned WIDTH  = 24,
  parameter int unsigned CYCLES = 20000
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned RECENT = 16;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Drawn with $urandom rather than randomize(), because Verilator sends each
  // randomize() call to an SMT solver and the loop then ran for minutes.
  class ram_cycle;
    bit                      read;
    bit                      write;
    bit                      same;
    bit                      recent;
    int unsigned             slot;
    int unsigned             read_addr;
    int unsigned             write_addr;
    logic        [WIDTH-1:0] data;

    // Read and write 3 in 4, same address 1 in 4, recent address 1 in 2
    function void draw();
      read       = ($urandom_range(3) != 0);
      write      = ($urandom_range(3) != 0);
      same       = ($urandom_range(3) == 0);
      recent     = 1'($urandom_range(1));
      slot       = $urandom_range(RECENT - 1);
      read_addr  = $urandom_range(DEPTH - 1);
      write_addr = $urandom_range(DEPTH - 1);
      data       = '0;
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        data = (data << 32) | WIDTH'($urandom());
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                  clk;
  logic                  read;
  logic [ADDR_WIDTH-1:0] read_addr;
  logic [     WIDTH-1:0] read_data;
  logic                  write;
  logic [ADDR_WIDTH-1:0] write_addr;
  logic [     WIDTH-1:0] write_data;

  hep_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) dut (
    .clk         (clk),
    .read_i      (read),
    .read_addr_i (read_addr),
    .read_data_o (read_data),
    .write_i     (write),
    .write_addr_i(write_addr),
    .write_data_i(write_data)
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
  int unsigned             collisions;

  initial begin
    automatic ram_cycle                stimulus = new();
    automatic bit                      expect_read = 1'b0;
    automatic logic        [WIDTH-1:0] expected = '0;
    automatic int unsigned             read_target;
    automatic int unsigned             write_target;

    errors     = 0;
    checks     = 0;
    collisions = 0;
    foreach (recent_addr[index]) recent_addr[index] = index % DEPTH;
    read       = 1'b0;
    write      = 1'b0;
    read_addr  = '0;
    write_addr = '0;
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
      read_target  = stimulus.recent ? recent_addr[stimulus.slot] : stimulus.read_addr;
      write_target = stimulus.same ? read_target : stimulus.write_addr;
      read         = stimulus.read;
      write        = stimulus.write;
      read_addr    = ADDR_WIDTH'(read_target);
      write_addr   = ADDR_WIDTH'(write_target);
      write_data   = stimulus.data;

      // A read of the address written in the same cycle returns the old data
      expect_read  = stimulus.read && written[read_target];
      expected     = reference[read_target];
      if (stimulus.read && stimulus.write && read_target == write_target && written[read_target]) begin
        collisions++;
      end

      if (stimulus.write) begin
        reference[write_target]   = stimulus.data;
        written[write_target]     = 1'b1;
        recent_addr[cycle%RECENT] = write_target;
      end
    end

    $display("checked reads %0d, read-during-write %0d", checks, collisions);
    if (errors == 0 && checks > CYCLES / 5 && collisions > CYCLES / 50) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
