// =============================================================================
// hep_page_table.svh : page tables of one function in host memory
// =============================================================================

typedef struct {
  xlate_status_e status;
  bit [63:0]     phys;
  page_size_e    page_size;
  bit [63:0]     entries[$];
} walk_result_t;

class hep_page_table;

  hep_host_mem  host;
  bit [63:0]    root;
  int           levels;
  bit [63:0]    table_pages[$];

  function new(hep_host_mem host, int levels);
    this.host = host;
    this.levels = levels;
    root = host.alloc(4096);
    table_pages.push_back(root);
  endfunction

  static function bit [63:0] entry_value(bit [63:0] address, bit present, bit read, bit write,
                                         bit leaf);
    return {12'h0, address[51:12], 8'h0, leaf, write, read, present};
  endfunction

  static function int index_at(bit [63:0] iova, int level);
    return int'((iova >> (12 + 9 * (level - 1))) & 64'h1FF);
  endfunction

  static function longint unsigned level_span(int level);
    return 64'h1 << (12 + 9 * (level - 1));
  endfunction

  // Address of the entry for iova at level, allocating tables on the way
  function bit [63:0] entry_address(bit [63:0] iova, int level, bit create = 1);
    bit [63:0] table_address = root;
    for (int k = levels; k > level; k--) begin
      bit [63:0] slot = table_address + 8 * index_at(iova, k);
      bit [63:0] entry = host.read64(slot);
      if (!entry[PTE_PRESENT] || entry[PTE_LEAF]) begin
        bit [63:0] next;
        if (!create) return 0;
        next = host.alloc(4096);
        table_pages.push_back(next);
        host.write64(slot, entry_value(next, 1, 1, 1, 0));
        entry = host.read64(slot);
      end
      table_address = {12'h0, entry[51:12], 12'h0};
    end
    return table_address + 8 * index_at(iova, level);
  endfunction

  // Maps one page of 4 KB, 2 MB or 1 GB
  function void map(bit [63:0] iova, bit [63:0] phys, page_size_e size, bit read = 1,
                    bit write = 1);
    int level = int'(size) + 1;
    bit [63:0] slot = entry_address(iova, level);
    host.write64(slot, entry_value(phys, 1, read, write, level > 1));
  endfunction

  // Maps bytes of fresh memory at iova with 4 KB pages and returns the physical base
  function bit [63:0] map_buffer(bit [63:0] iova, longint unsigned bytes, bit read = 1,
                                 bit write = 1);
    bit [63:0] first = iova & ~64'hFFF;
    longint unsigned pages = (iova + bytes - first + 4095) / 4096;
    bit [63:0] phys = host.alloc(pages * 4096);
    for (longint unsigned i = 0; i < pages; i++)
      map(first + i * 4096, phys + i * 4096, PAGE_4K, read, write);
    return phys + (iova - first);
  endfunction

  // Rewrites the flags of the entry at level that covers iova
  function void set_flags(bit [63:0] iova, int level, bit present, bit read, bit write);
    bit [63:0] slot = entry_address(iova, level, 0);
    bit [63:0] entry;
    if (slot == 0) return;
    entry = host.read64(slot);
    entry[PTE_PRESENT] = present;
    entry[PTE_READ] = read;
    entry[PTE_WRITE] = write;
    host.write64(slot, entry);
  endfunction

  // ===========================================================================
  // Walk as the specification describes it
  // ===========================================================================

  static function walk_result_t walk(hep_host_mem host, bit [63:0] root, int levels,
                                     bit [63:0] iova, access_e access, bit page_1g_enable);
    walk_result_t result;
    bit [63:0] table_address = {12'h0, root[51:12], 12'h0};
    inject_kind_e kind;
    result.status = XL_OK;
    result.phys = 0;
    result.page_size = PAGE_4K;
    if (levels < 1 || levels > 3) begin
      result.status = XL_VF_DISABLED;
      return result;
    end
    if (levels < 3 && (iova >> (12 + 9 * levels)) != 0) begin
      result.status = XL_OUT_OF_RANGE;
      return result;
    end
    if (levels == 3 && (iova >> 39) != 0) begin
      result.status = XL_OUT_OF_RANGE;
      return result;
    end
    for (int k = levels; k >= 1; k--) begin
      bit [63:0] slot = table_address + 8 * index_at(iova, k);
      bit [63:0] entry;
      result.entries.push_back(slot);
      if (host.injected(slot, 8, kind, 0)) begin
        result.status = XL_READ_ERROR;
        return result;
      end
      entry = host.read64(slot);
      if (!entry[PTE_PRESENT]) begin
        result.status = XL_NOT_PRESENT;
        return result;
      end
      if (k == 1 || entry[PTE_LEAF]) begin
        longint unsigned span = level_span(k);
        if (k == 3 && !page_1g_enable) begin
          result.status = XL_NOT_PRESENT;
          return result;
        end
        if ((access == ACCESS_READ && !entry[PTE_READ]) ||
            (access == ACCESS_WRITE && !entry[PTE_WRITE])) begin
          result.status = XL_PERMISSION;
          return result;
        end
        result.page_size = page_size_e'(k - 1);
        result.phys = ({12'h0, entry[51:12], 12'h0} & ~(span - 1)) | (iova & (span - 1));
        return result;
      end
      table_address = {12'h0, entry[51:12], 12'h0};
    end
    return result;
  endfunction

endclass
