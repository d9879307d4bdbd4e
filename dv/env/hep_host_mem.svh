// =============================================================================
// hep_host_mem.svh : sparse host memory and its error injection
// =============================================================================

typedef enum int {
  INJECT_POISON,
  INJECT_UR,
  INJECT_CA,
  INJECT_NO_COMPLETION
} inject_kind_e;

typedef struct {
  bit [63:0]    start;
  bit [63:0]    stop;
  inject_kind_e kind;
  int           remaining;
} inject_rule_t;

typedef struct {
  longint unsigned link_order;
  longint unsigned cycle;
  bit [63:0]       address;
  bit [15:0]       requester_id;
  byte unsigned    bytes[$];
} host_write_t;

class hep_host_mem;

  byte unsigned    mem[bit [63:0]];
  host_write_t     writes[$];
  inject_rule_t    rules[$];

  // Page allocators below and above 4 GB
  bit [63:0]       next_low  = 64'h0000_0000_1000_0000;
  bit [63:0]       next_high = 64'h0000_0002_0000_0000;

  // ===========================================================================
  // Access
  // ===========================================================================

  function byte unsigned read8(bit [63:0] address);
    return mem.exists(address) ? mem[address] : 8'h00;
  endfunction

  function void write8(bit [63:0] address, byte unsigned value);
    mem[address] = value;
  endfunction

  function bit [63:0] read64(bit [63:0] address);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i +: 8] = read8(address + i);
    return value;
  endfunction

  function void write64(bit [63:0] address, bit [63:0] value);
    for (int i = 0; i < 8; i++) write8(address + i, value[8*i +: 8]);
  endfunction

  function void read_bytes(bit [63:0] address, int count, ref byte unsigned bytes[$]);
    bytes.delete();
    for (int i = 0; i < count; i++) bytes.push_back(read8(address + i));
  endfunction

  function void write_bytes(bit [63:0] address, const ref byte unsigned bytes[$]);
    foreach (bytes[i]) write8(address + i, bytes[i]);
  endfunction

  function void fill(bit [63:0] address, int count, byte unsigned value);
    for (int i = 0; i < count; i++) write8(address + i, value);
  endfunction

  // ===========================================================================
  // Allocation, zeroed, aligned to align bytes
  // ===========================================================================

  function bit [63:0] alloc(longint unsigned bytes, longint unsigned align = 4096,
                            bit below_4g = 0);
    bit [63:0] address;
    if (below_4g) begin
      next_low = (next_low + align - 1) / align * align;
      address = next_low;
      next_low += bytes;
    end else begin
      next_high = (next_high + align - 1) / align * align;
      address = next_high;
      next_high += bytes;
    end
    return address;
  endfunction

  // ===========================================================================
  // Error injection on reads
  // ===========================================================================

  // A remaining count below 0 keeps the rule for every read
  function void inject(bit [63:0] start, longint unsigned bytes, inject_kind_e kind,
                       int count = -1);
    inject_rule_t rule;
    rule.start = start;
    rule.stop = start + bytes;
    rule.kind = kind;
    rule.remaining = count;
    rules.push_back(rule);
  endfunction

  function void clear_injections();
    rules.delete();
  endfunction

  // Removes the rules that start at start, used up or not
  function void withdraw(bit [63:0] start);
    for (int i = rules.size() - 1; i >= 0; i--)
      if (rules[i].start == start) rules.delete(i);
  endfunction

  // Finds a rule overlapping [start, start + bytes) and uses it up when consume is set
  function bit injected(bit [63:0] start, longint unsigned bytes, output inject_kind_e kind,
                        input bit consume = 1);
    foreach (rules[i]) begin
      if (rules[i].remaining == 0) continue;
      if (start < rules[i].stop && rules[i].start < start + bytes) begin
        kind = rules[i].kind;
        if (consume && rules[i].remaining > 0) rules[i].remaining--;
        return 1;
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // Write record in link order
  // ===========================================================================

  function void record_write(longint unsigned link_order, longint unsigned cycle,
                             bit [63:0] address, bit [15:0] requester_id,
                             const ref byte unsigned bytes[$]);
    host_write_t entry;
    entry.link_order = link_order;
    entry.cycle = cycle;
    entry.address = address;
    entry.requester_id = requester_id;
    entry.bytes = bytes;
    writes.push_back(entry);
    write_bytes(address, bytes);
  endfunction

  // Sequence of the last write that touched [start, start + bytes), or -1
  function longint last_write_to(bit [63:0] start, int bytes);
    for (int i = writes.size() - 1; i >= 0; i--) begin
      bit [63:0] stop = writes[i].address + writes[i].bytes.size();
      if (start < stop && writes[i].address < start + bytes) return writes[i].link_order;
    end
    return -1;
  endfunction

endclass
