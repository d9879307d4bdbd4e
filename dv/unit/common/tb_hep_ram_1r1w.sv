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

  class ram_cycle;
    rand bit                      read;
    rand bit                      write;
    rand bit                      same;
    rand bit                      recent;
    rand int unsigned             slot;
    rand int unsigned             read_addr;
    rand int unsigned             write_addr;
    rand logic        [WIDTH-1:0] data;

    constraint c_read {
      read dist {
        1'b1 := 3,
        1'b0 := 1
      };
    }
    constraint c_write {
      write dist {
        1'b1 := 3,
        1'b0 := 1
      };
    }
    constraint c_same {
      same dist {
        1'b1 := 1,
        1'b0 := 3
      };
    }
    constraint c_recent {
      recent dist {
        1'b1 := 1,
        1'b0 := 1
      };
    }
    constraint c_slot {slot < RECENT;}
    constraint c_addr {
      read_addr < DEPTH;
      write_addr < DEPTH;
    }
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

      if (!stimulus.randomize()) begin
        errors++;
        $error("randomize failed");
      end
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
