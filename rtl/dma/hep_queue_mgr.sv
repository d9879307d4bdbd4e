// =============================================================================
// hep_queue_mgr.sv : ring table, descriptor prefetch and writeback
// =============================================================================

module hep_queue_mgr
  import hep_pkg::*;
  import hep_queue_mgr_pkg::*;
#(
  parameter  int PAIRS       = NUM_QUEUE_PAIRS,
  parameter  int POOL_CHUNKS = CHUNKS,
  localparam int RINGS       = 2 * PAIRS,
  localparam int SHARED      = POOL_CHUNKS * SHARED_CHUNKS / CHUNKS
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  func_ctrl_t                    cfg_func_ctrl,
  output logic           [NUM_FUNC-1:0] qmgr_cfg_quiesce_ack,
  output logic           [NUM_FUNC-1:0] qmgr_cfg_reset_ack,
  output logic                          qmgr_tlptx_wb_valid,
  output egress_req_t                   qmgr_tlptx_wb,
  input  logic                          tlptx_qmgr_wb_ready,
  output logic                          qmgr_tlptx_wb_data_valid,
  output egress_data_t                  qmgr_tlptx_wb_data,
  input  logic                          tlptx_qmgr_wb_data_ready,
  output logic                          qmgr_tlptx_rd_valid,
  output egress_req_t                   qmgr_tlptx_rd,
  input  logic                          tlptx_qmgr_rd_ready,
  output logic                          qmgr_cpl_alloc_valid,
  output tag_alloc_req_t                qmgr_cpl_alloc,
  input  logic                          cpl_qmgr_alloc_ready,
  input  logic           [   TAG_W-1:0] cpl_qmgr_alloc_tag,
  input  logic                          cpl_qmgr_done_valid,
  input  read_done_t                    cpl_qmgr_done,
  output logic                          qmgr_cpl_rd_valid,
  output cpl_rd_req_t                   qmgr_cpl_rd,
  input  logic                          cpl_qmgr_rd_data_valid,
  input  logic           [  DATA_W-1:0] cpl_qmgr_rd_data,
  output logic                          qmgr_cpl_release_valid,
  output logic           [   TAG_W-1:0] qmgr_cpl_release_tag,
  output logic                          qmgr_xlate_req_valid,
  output xlate_req_t                    qmgr_xlate_req,
  input  logic                          xlate_qmgr_req_ready,
  input  logic                          xlate_qmgr_rsp_valid,
  input  xlate_rsp_t                    xlate_qmgr_rsp,
  output logic                          qmgr_xlate_release_valid,
  output pin_release_t                  qmgr_xlate_release,
  input  logic                          dmarx_qmgr_desc_req_valid,
  input  desc_req_t                     dmarx_qmgr_desc_req,
  output logic                          qmgr_dmarx_desc_req_ready,
  output logic                          qmgr_dmarx_desc_rsp_valid,
  output desc_rsp_t                     qmgr_dmarx_desc_rsp,
  input  logic                          dmarx_qmgr_done_valid,
  input  desc_done_t                    dmarx_qmgr_done,
  output logic                          qmgr_dmarx_done_ready,
  output logic                          qmgr_dmatx_desc_valid,
  output tx_desc_t                      qmgr_dmatx_desc,
  input  logic                          dmatx_qmgr_desc_ready,
  input  logic           [NUM_FUNC-1:0] dmatx_qmgr_func_hold,
  input  logic                          dmatx_qmgr_done_valid,
  input  desc_done_t                    dmatx_qmgr_done,
  output logic                          qmgr_dmatx_done_ready,
  output logic                          qmgr_irq_event_valid,
  output irq_event_t                    qmgr_irq_event,
  input  logic                          irq_qmgr_event_ready,
  output logic                          qmgr_stats_count_valid,
  output count_batch_t                  qmgr_stats_count,
  input  logic                          stats_qmgr_count_ready,
  input  reg_req_t                      mmio_reg_req,
  input  logic                          mmio_reg_req_valid,
  output logic                          reg_mmio_rsp_valid,
  output reg_rsp_t                      reg_mmio_rsp
);

  localparam int TX_FIFO_DEPTH = 4;
  localparam int IRQ_FIFO_DEPTH = 8;
  localparam int ACK_DELAY = 4;

  // ===========================================================================
  // Function resets
  // ===========================================================================

  // Quiesce and reset requests reach the units a cycle late. The quiesce
  // acknowledge delay starts from the same register.
  logic [NUM_FUNC-1:0] quiesce_q;
  logic [NUM_FUNC-1:0] reset_q;
  logic [NUM_FUNC-1:0] bus_master_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_q    <= '0;
      reset_q      <= '0;
      bus_master_q <= '0;
    end else begin
      quiesce_q    <= cfg_func_ctrl.quiesce_req;
      reset_q      <= cfg_func_ctrl.reset_req;
      bus_master_q <= cfg_func_ctrl.bus_master;
    end
  end

  // The PF reset holds every table in its cleared state
  logic clear_all;
  assign clear_all = reset_q[PF_FUNC];

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                        reg_op_valid;
  reg_op_t                     reg_op;
  logic                        qmap_write_valid;
  logic    [      QUEUE_W-1:0] qmap_write_pair;
  qmap_t                       qmap_write_value;
  logic                        wb_timer_write_valid;
  logic    [   WB_TIMER_W-1:0] wb_timer_write_value;
  logic                        idle_timer_write_valid;
  logic    [ IDLE_TIMER_W-1:0] idle_timer_write_value;
  qmap_t                       qmap                   [PAIRS];
  logic    [   WB_TIMER_W-1:0] wb_timer;
  logic    [ IDLE_TIMER_W-1:0] idle_timer;
  logic    [       FUNC_W-1:0] lookup_func;
  logic    [LOCAL_QUEUE_W-1:0] lookup_queue;
  logic    [      QUEUE_W-1:0] lookup_pair;
  logic                        lookup_hit;

  hep_queue_mgr_regs #(
    .PAIRS(PAIRS)
  ) u_regs (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .clear_all             (clear_all),
    .mmio_reg_req          (mmio_reg_req),
    .mmio_reg_req_valid    (mmio_reg_req_valid),
    .reg_op_valid          (reg_op_valid),
    .reg_op                (reg_op),
    .qmap_write_valid      (qmap_write_valid),
    .qmap_write_pair       (qmap_write_pair),
    .qmap_write_value      (qmap_write_value),
    .wb_timer_write_valid  (wb_timer_write_valid),
    .wb_timer_write_value  (wb_timer_write_value),
    .idle_timer_write_valid(idle_timer_write_valid),
    .idle_timer_write_value(idle_timer_write_value),
    .qmap                  (qmap),
    .wb_timer              (wb_timer),
    .idle_timer            (idle_timer),
    .lookup_func           (lookup_func),
    .lookup_queue          (lookup_queue),
    .lookup_pair           (lookup_pair),
    .lookup_hit            (lookup_hit)
  );

  // ===========================================================================
  // Ring stage
  // ===========================================================================

  logic                            handout_valid;
  logic       [        RING_W-1:0] handout_ring;
  logic       [      XL_CTX_W-1:0] handout_ctx;
  logic       [        WAIT_W-1:0] handout_entry;
  logic                            handout_refuse;
  logic                            handout_take;
  logic       [         RINGS-1:0] handout_ready;
  logic                            retire_valid;
  retire_t                         retire;
  logic                            retire_take;
  logic                            commit_valid;
  commit_t                         commit;
  logic                            commit_take;
  logic                            commit_empty;
  logic                            slot_avail;
  logic       [   READ_SLOT_W-1:0] slot_id;
  logic                            slot_take;
  logic       [        RING_W-1:0] slot_take_ring;
  logic       [        FUNC_W-1:0] slot_take_func;
  logic                            slot_release;
  logic       [   READ_SLOT_W-1:0] slot_release_id;
  logic       [    READ_SLOTS-1:0] slot_stale;
  logic                            slot_park;
  logic                            slot_free;
  logic       [   READ_SLOT_W-1:0] slot_event_id;
  logic                            kill_valid;
  logic       [        RING_W-1:0] kill_ring;
  logic                            halt_valid;
  logic                            record_avail;
  logic       [   WB_RECORD_W-1:0] record_id;
  logic                            record_take;
  logic                            record_release;
  logic       [   WB_RECORD_W-1:0] record_release_id;
  logic                            tx_pop;
  logic                            irq_room;
  logic                            done_arm_valid;
  logic       [        RING_W-1:0] done_arm_ring;
  logic                            done_check_valid;
  logic       [        RING_W-1:0] done_check_ring;
  logic                            wb_idle_valid;
  logic       [        RING_W-1:0] wb_idle_ring;
  logic       [  RING_INDEX_W-1:0] ring_head         [RINGS];
  logic       [  RING_INDEX_W-1:0] ring_handout      [RINGS];
  logic       [               3:0] ring_size_log     [RINGS];
  logic       [         RINGS-1:0] ring_expired;
  logic                            commit_room;
  logic                            stage2_valid;
  stage_t                          stage2;
  logic                            map_write_valid;
  logic       [RING_W+WSLOT_W-1:0] map_write_addr;
  logic       [       CHUNK_W-1:0] map_write_chunk;
  logic                            done_clear_valid;
  logic       [       CHUNK_W-1:0] done_clear_chunk;
  logic       [    DESC_BATCH-1:0] done_clear_mask;
  logic                            base_write_valid;
  logic       [        RING_W-1:0] base_write_ring;
  logic       [               1:0] base_write_dw;
  logic       [              63:7] base_write_value;
  logic                            chunk_free_valid;
  logic       [       CHUNK_W-1:0] chunk_free_id;
  logic                            irq_push_valid;
  irq_event_t                      irq_push;
  logic       [      NUM_FUNC-1:0] pipe_func_busy;
  logic                            fetch_limit;
  logic       [      NUM_FUNC-1:0] reset_ack;
  logic                            commit_in_range;
  logic                            done_clear_check;
  logic       [       CHUNK_W-1:0] borrowed;

  hep_queue_mgr_ring #(
    .TX_FIFO_DEPTH(TX_FIFO_DEPTH),
    .PAIRS        (PAIRS),
    .POOL_CHUNKS  (POOL_CHUNKS),
    .SHARED       (SHARED)
  ) u_ring (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .clear_all             (clear_all),
    .quiesce_req           (quiesce_q),
    .reset_req             (reset_q),
    .reset_ack             (reset_ack),
    .tx_func_hold          (dmatx_qmgr_func_hold),
    .reg_op_valid          (reg_op_valid),
    .reg_op                (reg_op),
    .qmap                  (qmap),
    .wb_timer              (wb_timer),
    .idle_timer            (idle_timer),
    .qmap_write_valid      (qmap_write_valid),
    .qmap_write_pair       (qmap_write_pair),
    .qmap_write_value      (qmap_write_value),
    .wb_timer_write_valid  (wb_timer_write_valid),
    .wb_timer_write_value  (wb_timer_write_value),
    .idle_timer_write_valid(idle_timer_write_valid),
    .idle_timer_write_value(idle_timer_write_value),
    .handout_valid         (handout_valid),
    .handout_ring          (handout_ring),
    .handout_ctx           (handout_ctx),
    .handout_entry         (handout_entry),
    .handout_refuse        (handout_refuse),
    .handout_take          (handout_take),
    .handout_ready         (handout_ready),
    .retire_valid          (retire_valid),
    .retire                (retire),
    .retire_take           (retire_take),
    .commit_valid          (commit_valid && commit_room),
    .commit                (commit),
    .commit_take           (commit_take),
    .slot_avail            (slot_avail),
    .slot_id               (slot_id),
    .slot_take             (slot_take),
    .slot_take_ring        (slot_take_ring),
    .slot_take_func        (slot_take_func),
    .slot_release          (slot_release),
    .slot_release_id       (slot_release_id),
    .slot_stale            (slot_stale),
    .slot_park             (slot_park),
    .slot_free             (slot_free),
    .slot_event_id         (slot_event_id),
    .kill_valid            (kill_valid),
    .kill_ring             (kill_ring),
    .halt_valid            (halt_valid),
    .record_avail          (record_avail),
    .record_id             (record_id),
    .record_take           (record_take),
    .record_release        (record_release),
    .record_release_id     (record_release_id),
    .tx_pop                (tx_pop),
    .irq_room              (irq_room),
    .fetch_limit           (fetch_limit),
    .done_arm_valid        (done_arm_valid),
    .done_arm_ring         (done_arm_ring),
    .done_check_valid      (done_check_valid),
    .done_check_ring       (done_check_ring),
    .wb_idle_valid         (wb_idle_valid),
    .wb_idle_ring          (wb_idle_ring),
    .ring_head             (ring_head),
    .ring_handout          (ring_handout),
    .ring_size_log         (ring_size_log),
    .ring_expired          (ring_expired),
    .stage2_valid          (stage2_valid),
    .stage2                (stage2),
    .map_write_valid       (map_write_valid),
    .map_write_addr        (map_write_addr),
    .map_write_chunk       (map_write_chunk),
    .done_clear_valid      (done_clear_valid),
    .done_clear_chunk      (done_clear_chunk),
    .done_clear_mask       (done_clear_mask),
    .base_write_valid      (base_write_valid),
    .base_write_ring       (base_write_ring),
    .base_write_dw         (base_write_dw),
    .base_write_value      (base_write_value),
    .chunk_free_valid      (chunk_free_valid),
    .chunk_free_id         (chunk_free_id),
    .irq_push_valid        (irq_push_valid),
    .irq_push              (irq_push),
    .pipe_func_busy        (pipe_func_busy),
    .done_clear_check      (done_clear_check),
    .commit_in_range       (commit_in_range),
    .borrowed              (borrowed)
  );

  // ===========================================================================
  // Descriptor store and stage outputs
  // ===========================================================================

  logic                                     fill_valid;
  logic       [                CHUNK_W-1:0] fill_chunk           [DESC_BATCH];
  logic       [             DESC_BATCH-1:0] fill_lanes;
  logic       [           DESC_ENTRY_W-1:0] fill_entry           [DESC_BATCH];
  logic                                     wake_valid;
  logic       [                 RING_W-1:0] wake_ring;
  logic       [           RING_INDEX_W-1:0] wake_start;
  logic                                     handout_result_valid;
  logic       [                 WAIT_W-1:0] handout_result_entry;
  logic                                     handout_result_retry;
  logic                                     tx_push_valid;
  tx_desc_t                                 tx_push;
  logic                                     fetch_rec_valid;
  fetch_rec_t                               fetch_rec;
  logic                                     wb_rec_valid;
  wb_rec_t                                  wb_rec;
  logic       [DESC_BATCH*DESC_BYTES*8-1:0] wb_payload;
  logic                                     wb_drop_valid;
  logic       [            WB_RECORD_W-1:0] wb_drop_record;
  logic                                     reg_rsp_valid;
  logic       [                       63:0] reg_rsp_data;
  logic       [               NUM_FUNC-1:0] stage_func_busy;
  logic                                     commit_done_ok;
  logic                                     rx_ok_valid;
  logic       [                 RING_W-1:0] rx_ok_ring;

  hep_queue_mgr_data #(
    .PAIRS      (PAIRS),
    .POOL_CHUNKS(POOL_CHUNKS)
  ) u_data (
    .clk                 (clk),
    .rst_n               (rst_n),
    .clear_all           (clear_all),
    .stage2_valid        (stage2_valid),
    .stage2              (stage2),
    .map_write_valid     (map_write_valid),
    .map_write_addr      (map_write_addr),
    .map_write_chunk     (map_write_chunk),
    .done_clear_valid    (done_clear_valid),
    .done_clear_chunk    (done_clear_chunk),
    .done_clear_mask     (done_clear_mask),
    .done_clear_check    (done_clear_check),
    .base_write_valid    (base_write_valid),
    .base_write_ring     (base_write_ring),
    .base_write_dw       (base_write_dw),
    .base_write_value    (base_write_value),
    .ring_head           (ring_head),
    .ring_handout        (ring_handout),
    .ring_size_log       (ring_size_log),
    .ring_expired        (ring_expired),
    .fill_valid          (fill_valid),
    .fill_chunk          (fill_chunk),
    .fill_lanes          (fill_lanes),
    .fill_entry          (fill_entry),
    .rx_done_valid       (dmarx_qmgr_done_valid),
    .rx_done             (dmarx_qmgr_done),
    .rx_done_ready       (qmgr_dmarx_done_ready),
    .tx_done_valid       (dmatx_qmgr_done_valid),
    .tx_done             (dmatx_qmgr_done),
    .tx_done_ready       (qmgr_dmatx_done_ready),
    .done_arm_valid      (done_arm_valid),
    .done_arm_ring       (done_arm_ring),
    .done_check_valid    (done_check_valid),
    .done_check_ring     (done_check_ring),
    .chunk_free_valid    (chunk_free_valid),
    .chunk_free_id       (chunk_free_id),
    .wake_valid          (wake_valid),
    .wake_ring           (wake_ring),
    .wake_start          (wake_start),
    .handout_result_valid(handout_result_valid),
    .handout_result_entry(handout_result_entry),
    .handout_result_retry(handout_result_retry),
    .desc_rsp_valid      (qmgr_dmarx_desc_rsp_valid),
    .desc_rsp            (qmgr_dmarx_desc_rsp),
    .tx_push_valid       (tx_push_valid),
    .tx_push             (tx_push),
    .fetch_rec_valid     (fetch_rec_valid),
    .fetch_rec           (fetch_rec),
    .wb_rec_valid        (wb_rec_valid),
    .wb_rec              (wb_rec),
    .wb_payload          (wb_payload),
    .wb_idle_valid       (wb_idle_valid),
    .wb_idle_ring        (wb_idle_ring),
    .wb_drop_valid       (wb_drop_valid),
    .wb_drop_record      (wb_drop_record),
    .reg_rsp_valid       (reg_rsp_valid),
    .reg_rsp_data        (reg_rsp_data),
    .stage_func_busy     (stage_func_busy),
    .commit_done_ok      (commit_done_ok),
    .rx_ok_valid         (rx_ok_valid),
    .rx_ok_ring          (rx_ok_ring)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
    end else begin
      reg_mmio_rsp_valid <= reg_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_rsp_valid) reg_mmio_rsp.rdata <= reg_rsp_data;
  end

  // ===========================================================================
  // Waiting descriptor requests
  // ===========================================================================

  logic [NUM_FUNC-1:0] handout_func_busy;

  hep_queue_mgr_handout #(
    .RINGS(RINGS)
  ) u_handout (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear_all     (clear_all),
    .desc_req_valid(dmarx_qmgr_desc_req_valid),
    .desc_req      (dmarx_qmgr_desc_req),
    .desc_req_ready(qmgr_dmarx_desc_req_ready),
    .lookup_func   (lookup_func),
    .lookup_queue  (lookup_queue),
    .lookup_pair   (lookup_pair),
    .lookup_hit    (lookup_hit),
    .handout_ready (handout_ready),
    .handout_valid (handout_valid),
    .handout_ring  (handout_ring),
    .handout_ctx   (handout_ctx),
    .handout_entry (handout_entry),
    .handout_refuse(handout_refuse),
    .handout_take  (handout_take),
    .result_valid  (handout_result_valid),
    .result_entry  (handout_result_entry),
    .result_retry  (handout_result_retry),
    .func_busy     (handout_func_busy)
  );

  // ===========================================================================
  // Descriptor reads
  // ===========================================================================

  logic                           fetch_xlate_valid;
  xlate_req_t                     fetch_xlate;
  logic                           fetch_xlate_ready;
  logic                           fetch_unpin_valid;
  pin_release_t                   fetch_unpin;
  logic                           fetch_unpin_take;
  logic                           prefetch_valid;
  xlate_prefetch_t                prefetch;
  logic                           prefetch_take;
  logic                           mrd_valid;
  egress_req_t                    mrd;
  logic                           mrd_ready;
  logic            [NUM_FUNC-1:0] fetch_func_busy;

  hep_queue_mgr_fetch #(
    .PAIRS(PAIRS)
  ) u_fetch (
    .clk               (clk),
    .rst_n             (rst_n),
    .clear_all         (clear_all),
    .quiesce_req       (quiesce_q),
    .bus_master        (bus_master_q),
    .slot_avail        (slot_avail),
    .slot_id           (slot_id),
    .slot_take         (slot_take),
    .slot_take_ring    (slot_take_ring),
    .slot_take_func    (slot_take_func),
    .slot_release      (slot_release),
    .slot_release_id   (slot_release_id),
    .slot_stale        (slot_stale),
    .slot_park         (slot_park),
    .slot_free         (slot_free),
    .slot_event_id     (slot_event_id),
    .kill_valid        (kill_valid),
    .kill_ring         (kill_ring),
    .halt_valid        (halt_valid),
    .fetch_rec_valid   (fetch_rec_valid),
    .fetch_rec         (fetch_rec),
    .wake_valid        (wake_valid),
    .wake_ring         (wake_ring),
    .wake_start        (wake_start),
    .retire_valid      (retire_valid),
    .retire            (retire),
    .retire_take       (retire_take),
    .xlate_req_valid   (fetch_xlate_valid),
    .xlate_req         (fetch_xlate),
    .xlate_req_ready   (fetch_xlate_ready),
    .xlate_rsp_valid   (xlate_qmgr_rsp_valid),
    .xlate_rsp         (xlate_qmgr_rsp),
    .unpin_valid       (fetch_unpin_valid),
    .unpin             (fetch_unpin),
    .unpin_take        (fetch_unpin_take),
    .prefetch_valid    (prefetch_valid),
    .prefetch          (prefetch),
    .prefetch_take     (prefetch_take),
    .tx_prefetch_valid (tx_push_valid),
    .tx_prefetch_func  (tx_push.func),
    .tx_prefetch_buffer(tx_push.buffer),
    .tx_prefetch_length(tx_push.length),
    .alloc_valid       (qmgr_cpl_alloc_valid),
    .alloc             (qmgr_cpl_alloc),
    .alloc_ready       (cpl_qmgr_alloc_ready),
    .alloc_tag         (cpl_qmgr_alloc_tag),
    .done_valid        (cpl_qmgr_done_valid),
    .done              (cpl_qmgr_done),
    .line_rd_valid     (qmgr_cpl_rd_valid),
    .line_rd           (qmgr_cpl_rd),
    .line_data_valid   (cpl_qmgr_rd_data_valid),
    .line_data         (cpl_qmgr_rd_data),
    .tag_release_valid (qmgr_cpl_release_valid),
    .tag_release       (qmgr_cpl_release_tag),
    .mrd_valid         (mrd_valid),
    .mrd               (mrd),
    .mrd_ready         (mrd_ready),
    .fill_valid        (fill_valid),
    .fill_chunk        (fill_chunk),
    .fill_lanes        (fill_lanes),
    .fill_entry        (fill_entry),
    .limit_reached     (fetch_limit),
    .func_busy         (fetch_func_busy)
  );

  // ===========================================================================
  // Writebacks
  // ===========================================================================

  logic                        wb_xlate_valid;
  xlate_req_t                  wb_xlate;
  logic                        wb_xlate_ready;
  logic                        wb_unpin_valid;
  pin_release_t                wb_unpin;
  logic                        wb_unpin_take;
  logic                        mwr_valid;
  egress_req_t                 mwr;
  logic                        mwr_ready;
  logic         [NUM_FUNC-1:0] wb_func_busy;

  hep_queue_mgr_wb u_wb (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear_all        (clear_all),
    .quiesce_req      (quiesce_q),
    .bus_master       (bus_master_q),
    .record_avail     (record_avail),
    .record_id        (record_id),
    .record_take      (record_take),
    .record_release   (record_release),
    .record_release_id(record_release_id),
    .wb_drop_valid    (wb_drop_valid),
    .wb_drop_record   (wb_drop_record),
    .wb_rec_valid     (wb_rec_valid),
    .wb_rec           (wb_rec),
    .wb_payload       (wb_payload),
    .xlate_req_valid  (wb_xlate_valid),
    .xlate_req        (wb_xlate),
    .xlate_req_ready  (wb_xlate_ready),
    .xlate_rsp_valid  (xlate_qmgr_rsp_valid),
    .xlate_rsp        (xlate_qmgr_rsp),
    .unpin_valid      (wb_unpin_valid),
    .unpin            (wb_unpin),
    .unpin_take       (wb_unpin_take),
    .mwr_valid        (mwr_valid),
    .mwr              (mwr),
    .mwr_ready        (mwr_ready),
    .mwr_data_valid   (qmgr_tlptx_wb_data_valid),
    .mwr_data         (qmgr_tlptx_wb_data),
    .mwr_data_ready   (tlptx_qmgr_wb_data_ready),
    .commit_valid     (commit_valid),
    .commit           (commit),
    .commit_take      (commit_take),
    .commit_empty     (commit_empty),
    .func_busy        (wb_func_busy)
  );

  // ===========================================================================
  // Egress requests
  // ===========================================================================

  // Writebacks and descriptor reads leave on ports of their own, so a read
  // that waits for non-posted credits holds back no writeback
  assign qmgr_tlptx_wb_valid = mwr_valid;
  assign qmgr_tlptx_wb       = mwr;
  assign mwr_ready           = tlptx_qmgr_wb_ready;
  assign qmgr_tlptx_rd_valid = mrd_valid;
  assign qmgr_tlptx_rd       = mrd;
  assign mrd_ready           = tlptx_qmgr_rd_ready;

  // ===========================================================================
  // Translation and pin release requests
  // ===========================================================================

  logic [NUM_FUNC-1:0] request_func_busy;
  logic                release_busy;

  hep_queue_mgr_requests u_requests (
    .clk              (clk),
    .rst_n            (rst_n),
    .wb_xlate_valid   (wb_xlate_valid),
    .wb_xlate         (wb_xlate),
    .wb_xlate_ready   (wb_xlate_ready),
    .fetch_xlate_valid(fetch_xlate_valid),
    .fetch_xlate      (fetch_xlate),
    .fetch_xlate_ready(fetch_xlate_ready),
    .prefetch_valid   (prefetch_valid),
    .prefetch         (prefetch),
    .prefetch_take    (prefetch_take),
    .xlate_req_valid  (qmgr_xlate_req_valid),
    .xlate_req        (qmgr_xlate_req),
    .xlate_req_ready  (xlate_qmgr_req_ready),
    .wb_unpin_valid   (wb_unpin_valid),
    .wb_unpin         (wb_unpin),
    .wb_unpin_take    (wb_unpin_take),
    .fetch_unpin_valid(fetch_unpin_valid),
    .fetch_unpin      (fetch_unpin),
    .fetch_unpin_take (fetch_unpin_take),
    .release_valid    (qmgr_xlate_release_valid),
    .release_req      (qmgr_xlate_release),
    .func_busy        (request_func_busy),
    .release_busy     (release_busy)
  );

  // ===========================================================================
  // Interrupt events and TX descriptors
  // ===========================================================================

  logic [$clog2(IRQ_FIFO_DEPTH+1)-1:0] irq_count;
  logic                                irq_push_ready;
  logic                                tx_push_ready;
  logic                                irq_pop_valid;
  logic                                irq_shown_q;
  logic                                count_path_busy;

  hep_fifo #(
    .WIDTH($bits(irq_event_t)),
    .DEPTH(IRQ_FIFO_DEPTH)
  ) u_irq_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(irq_push_valid),
    .push_ready_o(irq_push_ready),
    .push_data_i (irq_push),
    .pop_valid_o (irq_pop_valid),
    .pop_ready_i (irq_qmgr_event_ready && qmgr_irq_event_valid),
    .pop_data_o  (qmgr_irq_event),
    .count_o     (irq_count)
  );

  // An event is shown only once the counts queued before it have reached the
  // counter unit, so a host that answers the interrupt with a snapshot finds
  // the frames it reports counted. A shown event stays until it is taken.
  assign qmgr_irq_event_valid = irq_pop_valid && (irq_shown_q || !count_path_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_shown_q <= 1'b0;
    end else begin
      irq_shown_q <= qmgr_irq_event_valid && !irq_qmgr_event_ready;
    end
  end

  // Room for the events of the three operations that may already be past select
  assign irq_room = 32'(irq_count) + 3 < IRQ_FIFO_DEPTH;

  hep_fifo #(
    .WIDTH($bits(tx_desc_t)),
    .DEPTH(TX_FIFO_DEPTH)
  ) u_tx_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(tx_push_valid),
    .push_ready_o(tx_push_ready),
    .push_data_i (tx_push),
    .pop_valid_o (qmgr_dmatx_desc_valid),
    .pop_ready_i (dmatx_qmgr_desc_ready),
    .pop_data_o  (qmgr_dmatx_desc),
    .count_o     ()
  );

  assign tx_pop = qmgr_dmatx_desc_valid && dmatx_qmgr_desc_ready;

  // ===========================================================================
  // Outcome counts
  // ===========================================================================

  logic [NUM_FUNC-1:0] unit_func_busy;
  logic                unit_all_busy;
  logic [NUM_FUNC-1:0] quiesce_settled;
  logic [NUM_FUNC-1:0] held_busy;
  logic                count_busy;

  assign unit_func_busy = handout_func_busy | fetch_func_busy | wb_func_busy | pipe_func_busy
                        | stage_func_busy | request_func_busy;
  // A report that RX DMA offers holds every acknowledge, so that its frame
  // is counted first
  assign unit_all_busy  = retire_valid || !commit_empty || release_busy || dmarx_qmgr_done_valid;

  hep_queue_mgr_count #(
    .PAIRS(PAIRS)
  ) u_count (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .clear_all             (clear_all),
    .rx_ok_valid           (rx_ok_valid),
    .rx_ok_ring            (rx_ok_ring),
    .qmap                  (qmap),
    .commit_taken          (commit_valid && commit_room && commit_take),
    .commit                (commit),
    .commit_room           (commit_room),
    .flush_allow           (quiesce_settled & ~unit_func_busy & ~{NUM_FUNC{unit_all_busy}}),
    .count_block           (qmgr_cfg_reset_ack),
    .qmgr_stats_count_valid(qmgr_stats_count_valid),
    .qmgr_stats_count      (qmgr_stats_count),
    .stats_qmgr_count_ready(stats_qmgr_count_ready),
    .held_busy             (held_busy),
    .count_busy            (count_busy),
    .count_path_busy       (count_path_busy)
  );

  // ===========================================================================
  // Quiesce and reset acknowledges
  // ===========================================================================

  logic [NUM_FUNC-1:0] func_activity;
  logic                all_activity;

  assign func_activity = unit_func_busy | held_busy;
  assign all_activity  = unit_all_busy || count_busy;

  hep_queue_mgr_ack #(
    .ACK_DELAY(ACK_DELAY)
  ) u_ack (
    .clk            (clk),
    .rst_n          (rst_n),
    .quiesce_req    (cfg_func_ctrl.quiesce_req),
    .reset_req      (cfg_func_ctrl.reset_req),
    .quiesce_q      (quiesce_q),
    .reset_done     (reset_ack & ~held_busy & ~{NUM_FUNC{count_busy}}),
    .func_busy      (func_activity),
    .all_busy       (all_activity),
    .quiesce_settled(quiesce_settled),
    .quiesce_ack    (qmgr_cfg_quiesce_ack),
    .reset_ack      (qmgr_cfg_reset_ack)
  );

endmodule
