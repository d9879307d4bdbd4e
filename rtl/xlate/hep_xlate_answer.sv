// =============================================================================
// hep_xlate_answer.sv : lookup responses and fault records
// =============================================================================

module hep_xlate_answer
  import hep_pkg::*;
  import hep_xlate_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               pipe_answer_valid_s3,
  input  logic                               pipe_answer_fault_s3,
  input  logic          [   XL_CLIENT_W-1:0] pipe_answer_client_s3,
  input  logic          [      XL_CTX_W-1:0] pipe_answer_ctx_s3,
  input  logic          [        FUNC_W-1:0] pipe_answer_func_s3,
  input  logic          [        IOVA_W-1:0] pipe_answer_iova_s3,
  input  access_e                            pipe_answer_access_s3,
  input  xlate_status_e                      pipe_answer_status_s3,
  input  page_size_e                         pipe_answer_size_s3,
  input  logic          [      XL_PPN_W-1:0] pipe_answer_ppn_s3,
  input  logic          [      XL_SET_W-1:0] pipe_answer_set_s3,
  input  logic          [      XL_WAY_W-1:0] pipe_answer_way_s3,
  output logic                               xlate_client_rsp_valid [NUM_XL_CLIENTS],
  output xlate_rsp_t                         xlate_client_rsp       [NUM_XL_CLIENTS],
  output logic                               xlate_irq_fault_valid,
  output fault_rec_t                         xlate_irq_fault,
  input  logic                               irq_xlate_fault_ready,
  output logic          [XL_FAULT_CNT_W-1:0] answer_pipe_fault_count,
  output logic                               answer_fault_push_ready
);

  // ===========================================================================
  // Response
  // ===========================================================================

  xlate_rsp_t rsp_s3;

  always_comb begin
    logic [XL_VPN_W-1:0] mask;
    logic [XL_VPN_W-1:0] vpn;
    logic [        29:0] offset_mask;
    mask          = size_mask(pipe_answer_size_s3);
    vpn           = pipe_answer_iova_s3[XL_IOVA_TOP-1:PAGE_SHIFT];
    offset_mask   = {mask[2*PT_INDEX_W-1:0], {PAGE_SHIFT{1'b1}}};
    rsp_s3        = '0;
    rsp_s3.ctx    = pipe_answer_ctx_s3;
    rsp_s3.status = pipe_answer_status_s3;
    if (pipe_answer_status_s3 == XL_OK) begin
      rsp_s3.phys_addr = ADDR_W'({
        (pipe_answer_ppn_s3 & ~XL_PPN_W'(mask)) | XL_PPN_W'(vpn & mask),
        pipe_answer_iova_s3[PAGE_SHIFT-1:0]
      });
      rsp_s3.bytes_to_end = {1'b0, ~pipe_answer_iova_s3[29:0] & offset_mask} + 31'd1;
      rsp_s3.page_size = pipe_answer_size_s3;
      rsp_s3.handle = '{set: pipe_answer_set_s3, way: pipe_answer_way_s3};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
        xlate_client_rsp_valid[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
        xlate_client_rsp_valid[c] <= pipe_answer_valid_s3 && (32'(pipe_answer_client_s3) == c);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_XL_CLIENTS; c++) begin
      if (pipe_answer_valid_s3 && (32'(pipe_answer_client_s3) == c)) begin
        xlate_client_rsp[c] <= rsp_s3;
      end
    end
  end

  // ===========================================================================
  // Fault records, one per failed pinning lookup
  // ===========================================================================

  fault_rec_t                                fault_push;
  logic       [$clog2(XL_FAULT_DEPTH+1)-1:0] fault_count_raw;

  assign fault_push = '{
      func: pipe_answer_func_s3,
      reason: pipe_answer_status_s3,
      iova: pipe_answer_iova_s3,
      access : pipe_answer_access_s3
    };

  hep_fifo #(
    .WIDTH($bits(fault_rec_t)),
    .DEPTH(XL_FAULT_DEPTH)
  ) u_fault_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(pipe_answer_fault_s3),
    .push_ready_o(answer_fault_push_ready),
    .push_data_i (fault_push),
    .pop_valid_o (xlate_irq_fault_valid),
    .pop_ready_i (irq_xlate_fault_ready),
    .pop_data_o  (xlate_irq_fault),
    .count_o     (fault_count_raw)
  );

  assign answer_pipe_fault_count = XL_FAULT_CNT_W'(fault_count_raw);

endmodule
