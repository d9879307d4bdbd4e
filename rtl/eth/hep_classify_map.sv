// =============================================================================
// hep_classify_map.sv : instance map, default actions and their registers
// =============================================================================

module hep_classify_map
  import hep_pkg::*;
#(
  parameter int MAP_VLANS = 4096
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  func_ctrl_t                cfg_func_ctrl,
  input  reg_req_t                  mmio_reg_req,
  input  logic                      mmio_reg_req_valid,
  output logic                      reg_mmio_rsp_valid,
  output reg_rsp_t                  reg_mmio_rsp,
  output logic                      map_lookup_ready,
  input  logic                      lookup_map_valid,
  input  logic                      lookup_map_port,
  input  logic       [        11:0] lookup_map_vlan,
  output logic                      map_lookup_hit_s1,
  output logic       [  FUNC_W-1:0] map_lookup_func_s1,
  output action_t    [NUM_FUNC-1:0] map_default_action,
  output logic                      map_pf_reset_done
);

  // ===========================================================================
  // Request stage
  // ===========================================================================

  // Requests are held in a register before decode, because the read index
  // selects among every written flag.
  logic     reg_req_valid_q;

  // The function and BAR fields of the request are not decoded here, and
  // the function RAM takes its write data from func_write_data_q
  /* verilator lint_off UNUSEDSIGNAL */
  reg_req_t reg_req_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_req_valid_q <= 1'b0;
    end else begin
      reg_req_valid_q <= mmio_reg_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mmio_reg_req_valid) begin
      reg_req_q <= mmio_reg_req;
    end
  end

  // The function RAM has a write data register of its own, loaded in the same
  // cycle as reg_req_q. With the RAM as its only load it is placed beside the
  // macros, so hold at their data pins is met by repair with cells rather
  // than resting on the delay of a long wire from the request port.
  logic [FUNC_W-1:0] func_write_data_q;

  always_ff @(posedge clk) begin
    if (mmio_reg_req_valid && mmio_reg_req.write) begin
      func_write_data_q <= mmio_reg_req.wdata[FUNC_W-1:0];
    end
  end

  // ===========================================================================
  // Register decode
  // ===========================================================================

  // Register words are numbered as in the full map (port * 4096 + VLAN). A
  // map of fewer VLANs ignores writes above its last VLAN and reads them as
  // empty, and lookups of those VLANs miss.
  localparam int VLAN_W = 12;
  localparam int REG_INDEX_W = VLAN_W + 1;
  localparam int MAP_VLAN_W = $clog2(MAP_VLANS);
  localparam int ENTRIES = NUM_PORTS * MAP_VLANS;
  localparam int INDEX_W = $clog2(ENTRIES);

  logic                   map_region;
  logic                   default_region;
  logic [REG_INDEX_W-1:0] reg_index;
  logic [    INDEX_W-1:0] map_index;
  logic                   reg_in_map;
  logic                   reg_write;
  logic                   reg_read;
  logic                   map_reg_read;
  logic                   map_reg_write;
  logic                   default_write;

  assign map_region = (reg_req_q.offset[19:16] == 4'h5);
  assign default_region = (reg_req_q.offset[19:16] == 4'h6);
  assign reg_index = reg_req_q.offset[15:3];
  assign map_index = {reg_req_q.offset[15], reg_req_q.offset[3+:MAP_VLAN_W]};
  assign reg_in_map = {1'b0, reg_req_q.offset[14:3]} < REG_INDEX_W'(MAP_VLANS);
  assign reg_write = reg_req_valid_q && reg_req_q.write;
  assign reg_read = reg_req_valid_q && !reg_req_q.write;
  assign map_reg_read = reg_read && map_region;
  assign map_reg_write  = reg_write && map_region && reg_in_map &&
                          (reg_req_q.byte_enable[0] || reg_req_q.byte_enable[1]);
  assign default_write = reg_write && default_region && (int'(reg_index) < NUM_FUNC);

  // ===========================================================================
  // Instance map RAMs
  // ===========================================================================

  // Read port: a register read takes the slot, else a lookup. Write port:
  // register writes only.
  logic               ram_read;
  logic [INDEX_W-1:0] read_index;
  logic               read_in_map;
  logic [INDEX_W-1:0] lookup_index;
  logic               lookup_in_map;
  logic               func_write;
  logic               valid_write;
  logic [ FUNC_W-1:0] func_read_s1;
  logic               valid_read_s1;
  logic               written_s1;

  assign map_lookup_ready = !map_reg_read;
  assign ram_read         = map_reg_read || lookup_map_valid;
  assign lookup_index     = {lookup_map_port, lookup_map_vlan[MAP_VLAN_W-1:0]};
  assign lookup_in_map    = {1'b0, lookup_map_vlan} < REG_INDEX_W'(MAP_VLANS);
  assign read_index       = map_reg_read ? map_index : lookup_index;
  assign read_in_map      = map_reg_read ? reg_in_map : lookup_in_map;

  hep_ram_1r1w #(
    .DEPTH(ENTRIES),
    .WIDTH(FUNC_W)
  ) u_func_ram (
    .clk         (clk),
    .read_i      (ram_read),
    .read_addr_i (read_index),
    .read_data_o (func_read_s1),
    .write_i     (func_write),
    .write_addr_i(map_index),
    .write_data_i(func_write_data_q)
  );

  hep_ram_1r1w #(
    .DEPTH(ENTRIES),
    .WIDTH(1)
  ) u_valid_ram (
    .clk         (clk),
    .read_i      (ram_read),
    .read_addr_i (read_index),
    .read_data_o (valid_read_s1),
    .write_i     (valid_write),
    .write_addr_i(map_index),
    .write_data_i(reg_req_q.wdata[8] && reg_req_q.byte_enable[1])
  );

  // ===========================================================================
  // Written entries
  // ===========================================================================
  // The RAMs hold no reset value. A flag per entry records that the entry has
  // been written since the last reset, and an entry without it reads as
  // empty. Reset and PF FLR clear the flags at once, so the map is usable in
  // the first cycle after either, and a write is never lost to a clear pass.
  // The first write of an entry writes both fields, the missing one as 0.
  logic [ENTRIES-1:0] written_q;
  logic               pf_reset;
  logic               first_write;

  assign pf_reset    = cfg_func_ctrl.reset_req[PF_FUNC];
  assign first_write = map_reg_write && !written_q[map_index];
  assign func_write  = map_reg_write && (reg_req_q.byte_enable[0] || first_write);
  assign valid_write = map_reg_write && (reg_req_q.byte_enable[1] || first_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (pf_reset) begin
      written_q <= '0;
    end else if (map_reg_write) begin
      written_q[map_index] <= 1'b1;
    end
  end

  // A write in the cycle of a read leaves the RAM output old, and the flag is
  // sampled with the read so that both describe the same instant.
  always_ff @(posedge clk) begin
    if (ram_read) begin
      written_s1 <= read_in_map && written_q[read_index];
    end
  end

  assign map_lookup_hit_s1  = valid_read_s1 && written_s1;
  assign map_lookup_func_s1 = written_s1 ? func_read_s1 : '0;

  // ===========================================================================
  // PF FLR
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_pf_reset_done <= 1'b0;
    end else begin
      map_pf_reset_done <= pf_reset;
    end
  end

  // ===========================================================================
  // Default actions
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_default_action <= '0;
    end else if (pf_reset) begin
      map_default_action <= '0;
    end else if (default_write) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (reg_index == REG_INDEX_W'(f)) begin
          if (reg_req_q.byte_enable[0]) begin
            map_default_action[f].kind <= action_kind_e'(reg_req_q.wdata[1:0]);
          end
          if (reg_req_q.byte_enable[1]) begin
            map_default_action[f].queue <= reg_req_q.wdata[10:8];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Read response
  // ===========================================================================

  logic                   read_s1;
  logic                   map_read_s1;
  logic                   default_read_s1;
  logic [REG_INDEX_W-1:0] index_s1;
  logic [           63:0] read_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= reg_read;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_read) begin
      map_read_s1     <= map_region;
      default_read_s1 <= default_region;
      index_s1        <= reg_index;
    end
  end

  // Default actions are read by index, padded to every function number
  localparam int FUNC_SLOTS = 2 ** FUNC_W;

  action_t [FUNC_SLOTS-1:0] default_padded;
  action_t                  default_read;

  assign default_padded = (FUNC_SLOTS * $bits(action_t))'(map_default_action);
  assign default_read   = (index_s1 < REG_INDEX_W'(FUNC_SLOTS)) ? default_padded[index_s1[FUNC_W-1:0]] : '0;

  always_comb begin
    read_data_s1 = '0;
    if (map_read_s1) begin
      read_data_s1[6:0] = map_lookup_func_s1;
      read_data_s1[8]   = map_lookup_hit_s1;
    end else if (default_read_s1) begin
      read_data_s1[1:0]  = default_read.kind;
      read_data_s1[10:8] = default_read.queue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
    end else begin
      reg_mmio_rsp_valid <= read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s1) begin
      reg_mmio_rsp.rdata <= read_data_s1;
    end
  end

endmodule
