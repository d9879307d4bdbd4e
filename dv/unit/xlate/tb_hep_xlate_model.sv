// =============================================================================
// tb_hep_xlate_model.sv : host page tables and reference walk
// =============================================================================

package tb_hep_xlate_model;

  import hep_pkg::*;

  localparam logic [63:0] TABLE_BASE = 64'h0000_0040_0000_0000;

  // ===========================================================================
  // Host memory holding the page tables
  // ===========================================================================

  class host_tables;
    bit [63:0] mem[bit                [63:0]];
    bit [63:0] next_table;
    bit [39:0] root       [NUM_FUNC];
    int        levels     [NUM_FUNC];
    bit        enable     [NUM_FUNC];
    bit        large_1g;

    function new(bit page_1g_en);
      next_table = TABLE_BASE;
      large_1g   = page_1g_en;
      foreach (root[f]) begin
        root[f]   = '0;
        levels[f] = 0;
        enable[f] = 1'b0;
      end
    endfunction

    function bit [63:0] read(bit [63:0] addr);
      return mem.exists(addr) ? mem[addr] : 64'd0;
    endfunction

    function bit [63:0] new_table();
      bit [63:0] addr;
      addr       = next_table;
      next_table = next_table + 64'd4096;
      return addr;
    endfunction

    static function int index_of(bit [63:0] iova, int level);
      return int'((iova >> (12 + 9 * (level - 1))) & 64'h1FF);
    endfunction

    static function bit [63:0] leaf_entry(bit [63:0] phys, int level, bit read, bit write,
                                          bit present);
      bit [63:0] entry;
      entry    = phys & 64'h000F_FFFF_FFFF_F000;
      entry[0] = present;
      entry[1] = read;
      entry[2] = write;
      entry[3] = (level > 1);
      return entry;
    endfunction

    // Give function f a fresh top-level table
    function void setup(int func, int lv);
      bit [63:0] top;
      top          = new_table();
      root[func]   = top[51:12];
      levels[func] = lv;
      enable[func] = 1'b1;
    endfunction

    // Address of the entry at the given level on the path to iova, building
    // tables on the way. A large leaf on the path is split into a table of
    // the same mappings one level down.
    function bit [63:0] entry_addr(int func, bit [63:0] iova, int level);
      bit [63:0] table_addr;
      table_addr = {12'd0, root[func], 12'd0};
      for (int l = levels[func]; l > level; l--) begin
        bit [63:0] addr;
        bit [63:0] entry;
        addr  = table_addr + 64'(index_of(iova, l) * 8);
        entry = read(addr);
        if (!entry[0]) begin
          bit [63:0] fresh;
          fresh     = new_table();
          mem[addr] = fresh | 64'h7;
          entry     = mem[addr];
        end else if (entry[3]) begin
          bit [63:0] fresh;
          bit [63:0] base;
          bit [63:0] step;
          fresh = new_table();
          base  = entry & 64'h000F_FFFF_FFFF_F000;
          step  = 64'd1 << (12 + 9 * (l - 2));
          for (int k = 0; k < 512; k++) begin
            mem[fresh+64'(k*8)] = leaf_entry(base + 64'(k) * step, l - 1, entry[1], entry[2], 1'b1);
          end
          mem[addr] = fresh | 64'h7;
          entry     = mem[addr];
        end
        table_addr = entry & 64'h000F_FFFF_FFFF_F000;
      end
      return table_addr + 64'(index_of(iova, level) * 8);
    endfunction

    function void map(int func, bit [63:0] iova, int level, bit [63:0] phys, bit read, bit write);
      bit [63:0] addr;
      addr      = entry_addr(func, iova, level);
      mem[addr] = leaf_entry(phys, level, read, write, 1'b1);
    endfunction

    // Clear the entry at the given level on the path (not present)
    function void unmap(int func, bit [63:0] iova, int level);
      bit [63:0] addr;
      addr      = entry_addr(func, iova, level);
      mem[addr] = 64'd0;
    endfunction

    // Reference walk, from the specification's page-table format
    function void walk(int func, bit [63:0] iova, access_e access, bit active,
                       output xlate_status_e status, output bit [63:0] phys,
                       output page_size_e size, output bit [63:0] entries[$]);
      bit [63:0] table_addr;
      status  = XL_OK;
      phys    = '0;
      size    = PAGE_4K;
      entries = {};
      if (!active || !enable[func] || (levels[func] == 0) || (func == 0) || (func > NUM_VF)) begin
        status = XL_VF_DISABLED;
        return;
      end
      if ((iova >> (12 + 9 * levels[func])) != 0) begin
        status = XL_OUT_OF_RANGE;
        return;
      end
      table_addr = {12'd0, root[func], 12'd0};
      for (int l = levels[func]; l >= 1; l--) begin
        bit [63:0] addr;
        bit [63:0] entry;
        addr = table_addr + 64'(index_of(iova, l) * 8);
        entries.push_back(addr);
        entry = read(addr);
        if (!entry[0]) begin
          status = XL_NOT_PRESENT;
          return;
        end
        if ((l == 1) || entry[3]) begin
          bit [63:0] mask;
          if ((l == 3) && !large_1g) begin
            status = XL_NOT_PRESENT;
            return;
          end
          mask = (64'd1 << (12 + 9 * (l - 1))) - 1;
          size = page_size_e'(l - 1);
          if ((access == ACCESS_WRITE) ? !entry[2] : !entry[1]) begin
            status = XL_PERMISSION;
            return;
          end
          phys = ((entry & 64'h000F_FFFF_FFFF_F000) & ~mask) | (iova & mask);
          return;
        end
        table_addr = entry & 64'h000F_FFFF_FFFF_F000;
      end
    endfunction
  endclass

  // ===========================================================================
  // One translation request and its outcome
  // ===========================================================================

  class lookup_item;
    rand int unsigned        client;
    rand int unsigned        ctx;
    rand int unsigned        func;
    rand bit          [63:0] iova;
    rand bit                 write;
    rand bit                 pin;
    rand int unsigned        hold;

    // Checked against the reference walk when the response arrives
    bit                      check           = 1'b1;
    bit                      done;
    longint                  issue_time;
    xlate_rsp_t              rsp;
    longint                  rsp_time;
    longint                  release_time;
    bit                      released;
    bit                      manual_release;

    constraint c_client {client < NUM_XL_CLIENTS;}
    constraint c_ctx {ctx < 64;}
    constraint c_hold {hold inside {[0 : 40]};}

    function access_e access ();
      return write ? ACCESS_WRITE : ACCESS_READ;
    endfunction
  endclass

endpackage
