// =============================================================================
// hep_xlate_tlb.sv : IOTLB way RAMs and clear after reset
// =============================================================================

module hep_xlate_tlb
  import hep_pkg::*;
  import hep_xlate_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  output logic                      tlb_pipe_init_active,
  input  logic                      pipe_tlb_read_s0,
  input  logic       [XL_SET_W-1:0] pipe_tlb_set_s0,
  input  logic       [ XL_WAYS-1:0] pipe_tlb_write_s2,
  input  logic       [XL_SET_W-1:0] pipe_tlb_set_s2,
  input  tlb_entry_t                pipe_tlb_write_data_s2[XL_WAYS],
  output tlb_entry_t                tlb_pipe_read_data_s1 [XL_WAYS]
);

  // ===========================================================================
  // Clear after reset
  // ===========================================================================

  // The way RAMs have no reset, so every set is written invalid before the
  // first lookup is taken.
  logic                init_active_q;
  logic [XL_SET_W-1:0] init_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_set_q    <= '0;
    end else if (init_active_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == '1) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign tlb_pipe_init_active = init_active_q;

  // ===========================================================================
  // Way RAMs
  // ===========================================================================

  // One access per way per cycle: the S0 read of every way, or the S2 write
  // of some ways, never both, because S0 holds while S2 carries a writing op.
  for (genvar w = 0; w < XL_WAYS; w++) begin : g_way
    logic                  ram_req;
    logic                  ram_write;
    logic [  XL_SET_W-1:0] ram_addr;
    logic [XL_ENTRY_W-1:0] ram_wdata;
    logic [XL_ENTRY_W-1:0] ram_rdata;

    assign ram_req = init_active_q || pipe_tlb_read_s0 || pipe_tlb_write_s2[w];
    assign ram_write = init_active_q || pipe_tlb_write_s2[w];
    assign ram_addr  = init_active_q ? init_set_q :
        (pipe_tlb_write_s2[w] ? pipe_tlb_set_s2 : pipe_tlb_set_s0);
    assign ram_wdata = init_active_q ? '0 : pipe_tlb_write_data_s2[w];

    hep_ram_sp #(
      .DEPTH(XL_SETS),
      .WIDTH(XL_ENTRY_W)
    ) u_ram (
      .clk         (clk),
      .req_i       (ram_req),
      .write_i     (ram_write),
      .addr_i      (ram_addr),
      .write_data_i(ram_wdata),
      .read_data_o (ram_rdata)
    );

    assign tlb_pipe_read_data_s1[w] = tlb_entry_t'(ram_rdata);
  end

endmodule
