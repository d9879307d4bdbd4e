// =============================================================================
// hep_cpl_tracker_formal.sv : formal harness of hep_cpl_tracker
// =============================================================================

module hep_cpl_tracker_formal
  import hep_pkg::*;
(
  input logic                   clk,
  input logic                   alloc_valid,
  input tag_alloc_req_t         alloc_req,
  input logic                   release_valid,
  input logic [TAG_INDEX_W-1:0] release_tag,
  input logic                   cpl_valid,
  input cpl_hdr_t               cpl_hdr,
  input logic [            1:0] quiesce,
  input logic                   reg_valid,
  input reg_req_t               reg_req
);

  localparam int WALK_TAG_BASE = 112;

  // ===========================================================================
  // Reset and free constants
  // ===========================================================================

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // Uninitialized and never written, so it holds one arbitrary tag
  logic [TAG_INDEX_W-1:0] watch_tag;

  always_ff @(posedge clk) watch_tag <= watch_tag;

  // ===========================================================================
  // Unit under test, walk client only
  // ===========================================================================

  func_ctrl_t     func_ctrl;
  tlp_beat_t      beat;
  logic           client_alloc_valid  [NUM_CPL_CLIENTS];
  tag_alloc_req_t client_alloc        [NUM_CPL_CLIENTS];
  logic           alloc_ready         [NUM_CPL_CLIENTS];
  logic [TAG_W-1:0] alloc_tag         [NUM_CPL_CLIENTS];
  logic           done_valid          [NUM_CPL_CLIENTS];
  read_done_t     done                [NUM_CPL_CLIENTS];
  logic           rd_valid            [NUM_CPL_CLIENTS];
  cpl_rd_req_t    rd_req              [NUM_CPL_CLIENTS];
  logic           rd_data_valid       [NUM_CPL_CLIENTS];
  logic [DATA_W-1:0] rd_data          [NUM_CPL_CLIENTS];
  logic           client_release_valid[NUM_CPL_CLIENTS];
  logic [TAG_W-1:0] client_release_tag[NUM_CPL_CLIENTS];

  always_comb begin
    func_ctrl             = '0;
    func_ctrl.quiesce_req = NUM_FUNC'(quiesce);
    beat                  = '0;
    beat.sop              = 1'b1;
    beat.eop              = 1'b1;
    for (int c = 0; c < NUM_CPL_CLIENTS; c++) begin
      client_alloc_valid[c]   = (c == CPL_CLIENT_XLATE) && alloc_valid;
      client_alloc[c]         = alloc_req;
      rd_valid[c]             = 1'b0;
      rd_req[c]               = '0;
      client_release_valid[c] = (c == CPL_CLIENT_XLATE) && release_valid;
      client_release_tag[c]   = TAG_W'(release_tag);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hep_cpl_tracker dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .tlprx_cpl_valid          (cpl_valid),
    .tlprx_cpl_beat           (beat),
    .tlprx_cpl_hdr            (cpl_hdr),
    .cpl_cfg_err_valid        (),
    .cpl_cfg_err              (),
    .cpl_cfg_outstanding      (),
    .cfg_func_ctrl            (func_ctrl),
    .cpl_cfg_quiesce_ack      (),
    .cpl_cfg_reset_ack        (),
    .client_cpl_alloc_valid   (client_alloc_valid),
    .client_cpl_alloc         (client_alloc),
    .cpl_client_alloc_ready   (alloc_ready),
    .cpl_client_alloc_tag     (alloc_tag),
    .cpl_client_done_valid    (done_valid),
    .cpl_client_done          (done),
    .client_cpl_rd_valid      (rd_valid),
    .client_cpl_rd            (rd_req),
    .cpl_client_rd_data_valid (rd_data_valid),
    .cpl_client_rd_data       (rd_data),
    .client_cpl_release_valid (client_release_valid),
    .client_cpl_release_tag   (client_release_tag),
    .dmatx_cpl_reserve_valid  (1'b0),
    .dmatx_cpl_reserve_lines  ('0),
    .cpl_dmatx_reserve_ready  (),
    .dmatx_cpl_unreserve_valid(1'b0),
    .dmatx_cpl_unreserve_lines('0),
    .mmio_reg_req             (reg_req),
    .mmio_reg_req_valid       (reg_valid),
    .reg_mmio_rsp_valid       (),
    .reg_mmio_rsp             ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hep_cpl_tracker_props u_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .pf_reset   (func_ctrl.reset_req[PF_FUNC]),
    .alloc_ready(alloc_ready),
    .alloc_tag  (alloc_tag),
    .done_valid (done_valid),
    .done       (done),
    .finish_now (dut.finish_now),
    .finish_tag (dut.finish_tag),
    .retire_any (dut.retire_any),
    .retire_tag (dut.retire_tag),
    .watch_tag_i(watch_tag)
  );

  // ===========================================================================
  // Walk client
  // ===========================================================================
  // The client holds its request until granted, asks for one line of function
  // 0 or 1, and releases a tag once, after its done event.

  logic [NUM_TAGS-1:0] client_done_q;
  logic                alloc_wait_q;
  tag_alloc_req_t      alloc_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      client_done_q <= '0;
      alloc_wait_q  <= 1'b0;
    end else begin
      alloc_wait_q <= alloc_valid && !alloc_ready[CPL_CLIENT_XLATE];
      alloc_held_q <= alloc_req;
      if (done_valid[CPL_CLIENT_XLATE]) begin
        client_done_q[done[CPL_CLIENT_XLATE].tag[TAG_INDEX_W-1:0]] <= 1'b1;
      end
      if (release_valid) begin
        client_done_q[release_tag] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    assume (!alloc_wait_q || (alloc_valid && alloc_req == alloc_held_q));
    assume (!alloc_valid || (alloc_req.lines == READ_LINES_W'(1) && alloc_req.func < FUNC_W'(2)));
    assume (!release_valid || client_done_q[release_tag]);
  end

endmodule
