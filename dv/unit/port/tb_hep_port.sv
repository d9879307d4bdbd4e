// =============================================================================
// tb_hep_port.sv : port outcomes, buffer share and TX mux
// =============================================================================

module tb_hep_port
  import hep_pkg::*;
#(
  parameter int PORT_INDEX = 0,
  parameter int BLOCKS     = PKT_BLOCKS,
  parameter int FUNCS      = NUM_FUNC
);

  localparam int BLOCK_BEATS = PKT_BEATS_PER_BLOCK;
  localparam int RELEASE_MARGIN = 1200;
  localparam int CAP_FUNC = 3;
  localparam int CAP_BLOCKS = 10;
  localparam int STOP_FUNC = 5;

  // Longest frame that the throttles below let into the buffer
  localparam int ROOM_BYTES = (BLOCKS - 8) * PKT_BLOCK_BYTES;
  localparam int LONG_FRAME_BYTES = (ROOM_BYTES < MAX_FRAME_BYTES + 64) ? ROOM_BYTES :
      MAX_FRAME_BYTES + 64;

  typedef enum int {
    MODE_RANDOM   = 0,
    MODE_OVERFLOW = 1,
    MODE_CAP      = 2,
    MODE_RESET    = 3,
    MODE_LINE     = 4,
    MODE_RECORDS  = 5,
    MODE_STOP     = 6
  } mode_e;

  // ===========================================================================
  // Frames
  // ===========================================================================

  class rx_frame;
    int                    id;
    int                    length;
    bit                    error;
    logic     [DATA_W-1:0] beats    [$];
    verdict_t              verdict;
    int                    blocks;
    bit                    overflow;

    function void fill(int size);
      length = size;
      beats.delete();
      for (int i = 0; i < (size + BEAT_BYTES - 1) / BEAT_BYTES; i++) begin
        logic [DATA_W-1:0] data;
        for (int w = 0; w < DATA_W / 32; w++) data[32*w+:32] = $urandom();
        beats.push_back(data);
      end
      blocks = (size + PKT_BLOCK_BYTES - 1) / PKT_BLOCK_BYTES;
    endfunction
  endclass

  class rx_choice;
    rand int unsigned length;
    rand bit          error;
    rand int unsigned gap;
    rand int unsigned beat_gap_percent;
    int               max_length;
    constraint c_length {
      length dist {
        [  60 :        128] := 40,
        [ 129 :        600] := 30,
        [ 601 :       2000] := 15,
        [2001 : max_length] := 15
      };
      length <= max_length;
      length >= 60;
    }
    constraint c_error {
      error dist {
        1'b1 := 5,
        1'b0 := 95
      };
    }
    constraint c_gap {
      gap dist {
        0        := 40,
        [1 :  4] := 40,
        [5 : 40] := 20
      };
    }
    constraint c_beat_gap {
      beat_gap_percent dist {
        0        := 70,
        [1 : 30] := 30
      };
    }
  endclass

  class tx_frame;
    int                length;
    logic [DATA_W-1:0] beats  [$];

    function void fill(int size);
      length = size;
      beats.delete();
      for (int i = 0; i < (size + BEAT_BYTES - 1) / BEAT_BYTES; i++) begin
        logic [DATA_W-1:0] data;
        for (int w = 0; w < DATA_W / 32; w++) data[32*w+:32] = $urandom();
        beats.push_back(data);
      end
    endfunction
  endclass

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                             clk;
  logic                             rst_n;
  logic         [       DATA_W-1:0] mac_rx_tdata;
  logic         [   BEAT_BYTES-1:0] mac_rx_tkeep;
  logic                             mac_rx_tvalid;
  logic                             mac_rx_tlast;
  logic         [MAC_RX_USER_W-1:0] mac_rx_tuser;
  logic         [       DATA_W-1:0] mac_tx_tdata;
  logic         [   BEAT_BYTES-1:0] mac_tx_tkeep;
  logic                             mac_tx_tvalid;
  logic                             mac_tx_tlast;
  logic                             mac_tx_tuser;
  logic                             mac_tx_tready;
  func_ctrl_t                       cfg_func_ctrl;
  logic         [     NUM_FUNC-1:0] quiesce_ack;
  logic         [     NUM_FUNC-1:0] reset_ack;
  logic                             parser_beat_valid;
  axis_beat_t                       parser_beat;
  logic                             parser_sof;
  logic                             verdict_valid;
  verdict_t                         verdict;
  logic                             dmarx_frame_valid;
  rx_frame_t                        dmarx_frame;
  logic                             dmarx_frame_ready;
  logic         [     NUM_FUNC-1:0] dmarx_func_ready;
  logic                             dmarx_rd_valid;
  pkt_addr_t                        dmarx_rd_addr;
  logic                             dmarx_rd_ready;
  logic                             dmarx_rd_data_valid;
  logic         [       DATA_W-1:0] dmarx_rd_data;
  logic         [  PKT_BLOCK_W-1:0] dmarx_rd_next_block;
  logic                             dmarx_release_valid;
  logic         [  PKT_BLOCK_W-1:0] dmarx_release_block;
  logic                             host_valid;
  axis_beat_t                       host_beat;
  logic                             host_ready;
  logic                             fwd_out_valid;
  axis_beat_t                       fwd_out_beat;
  logic                             fwd_out_ready;
  logic                             fwd_in_valid;
  axis_beat_t                       fwd_in_beat;
  logic                             fwd_in_ready;
  logic                             loopback;
  logic                             dut_fwd_in_valid;
  axis_beat_t                       dut_fwd_in_beat;
  logic                             dut_fwd_out_ready;
  logic                             count_valid;
  count_event_t                     count;
  logic                             count_ready;
  reg_req_t                         reg_req;
  logic                             reg_req_valid;
  logic                             reg_rsp_valid;
  reg_rsp_t                         reg_rsp;

  hep_port #(
    .PORT_INDEX(PORT_INDEX),
    .BLOCKS    (BLOCKS),
    .FUNCS     (FUNCS)
  ) dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .mac_rx_tdata            (mac_rx_tdata),
    .mac_rx_tkeep            (mac_rx_tkeep),
    .mac_rx_tvalid           (mac_rx_tvalid),
    .mac_rx_tlast            (mac_rx_tlast),
    .mac_rx_tuser            (mac_rx_tuser),
    .mac_tx_tdata            (mac_tx_tdata),
    .mac_tx_tkeep            (mac_tx_tkeep),
    .mac_tx_tvalid           (mac_tx_tvalid),
    .mac_tx_tlast            (mac_tx_tlast),
    .mac_tx_tuser            (mac_tx_tuser),
    .mac_tx_tready           (mac_tx_tready),
    .cfg_func_ctrl           (cfg_func_ctrl),
    .port_cfg_quiesce_ack    (quiesce_ack),
    .port_cfg_reset_ack      (reset_ack),
    .port_parser_beat_valid  (parser_beat_valid),
    .port_parser_beat        (parser_beat),
    .port_parser_sof         (parser_sof),
    .cls_port_verdict_valid  (verdict_valid),
    .cls_port_verdict        (verdict),
    .port_dmarx_frame_valid  (dmarx_frame_valid),
    .port_dmarx_frame        (dmarx_frame),
    .dmarx_port_frame_ready  (dmarx_frame_ready),
    .dmarx_port_func_ready   (dmarx_func_ready),
    .dmarx_port_rd_valid     (dmarx_rd_valid),
    .dmarx_port_rd_addr      (dmarx_rd_addr),
    .port_dmarx_rd_ready     (dmarx_rd_ready),
    .port_dmarx_rd_data_valid(dmarx_rd_data_valid),
    .port_dmarx_rd_data      (dmarx_rd_data),
    .port_dmarx_rd_next_block(dmarx_rd_next_block),
    .dmarx_port_release_valid(dmarx_release_valid),
    .dmarx_port_release_block(dmarx_release_block),
    .dmatx_port_valid        (host_valid),
    .dmatx_port_beat         (host_beat),
    .port_dmatx_ready        (host_ready),
    .port_peer_fwd_valid     (fwd_out_valid),
    .port_peer_fwd_beat      (fwd_out_beat),
    .peer_port_fwd_ready     (dut_fwd_out_ready),
    .peer_port_fwd_valid     (dut_fwd_in_valid),
    .peer_port_fwd_beat      (dut_fwd_in_beat),
    .port_peer_fwd_ready     (fwd_in_ready),
    .port_stats_count_valid  (count_valid),
    .port_stats_count        (count),
    .stats_port_count_ready  (count_ready),
    .mmio_reg_req            (reg_req),
    .mmio_reg_req_valid      (reg_req_valid),
    .reg_mmio_rsp_valid      (reg_rsp_valid),
    .reg_mmio_rsp            (reg_rsp)
  );

  // In loopback the port forwards into its own MAC TX, so that forwarding
  // and RX DMA share one packet buffer read port
  assign dut_fwd_in_valid  = loopback ? fwd_out_valid : fwd_in_valid;
  assign dut_fwd_in_beat   = loopback ? fwd_out_beat : fwd_in_beat;
  assign dut_fwd_out_ready = loopback ? fwd_in_ready : fwd_out_ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Test state
  // ===========================================================================

  mode_e       mode;
  longint      cycle;
  int unsigned errors;
  int unsigned frames_sent;
  int unsigned orphans_sent;
  int unsigned orphans_expected;
  int unsigned counts_checked;
  int unsigned forwards_checked;
  int unsigned delivers_checked;
  int unsigned host_frames_checked;
  int unsigned peer_frames_checked;
  int unsigned overflow_drops;
  int unsigned cap_drops;
  int unsigned first_cycle_frames;
  int unsigned reg_reads_checked;
  int          dma_ready_percent;
  int          dma_read_percent;
  bit          refuse_allowed;
  int unsigned stop_waiting;
  bit          verdict_hold;
  int unsigned refused_expected;
  int unsigned refused_seen;
  int unsigned refused_counted;
  int unsigned records_accepted;
  int          dma_release_max;
  longint      line_bytes;
  longint      line_cycles;
  bit          dma_release_enable;
  int          verdict_deliver_only;
  int          stats_ready_percent;
  int          peer_ready_percent;
  int          mac_ready_percent;
  bit          tx_sources_enable;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("[%0d] %s", cycle, message);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Frames on their way, in MAC order
  rx_frame      parser_expected  [       $];
  rx_frame      verdict_pending  [       $];
  longint       verdict_due      [       $];
  longint       last_verdict_due;
  count_event_t count_expected   [       $];
  rx_frame      forward_expected [       $];
  // Delivered frames keep their order within a function only
  rx_frame      deliver_expected [NUM_FUNC][$];

  function automatic int deliver_count();
    int total;
    total = 0;
    foreach (deliver_expected[f]) total += deliver_expected[f].size();
    return total;
  endfunction

  // Upper bound of the blocks in use, for throttling MAC RX in random traffic
  int           blocks_claimed;
  int           blocks_returning [       $];
  longint       blocks_return_at [       $];
  int           held_model       [NUM_FUNC];
  int           free_model;

  function automatic void claim_return(int blocks);
    blocks_returning.push_back(blocks);
    blocks_return_at.push_back(cycle + RELEASE_MARGIN);
  endfunction

  always @(posedge clk) begin
    while (blocks_return_at.size() != 0 && blocks_return_at[0] <= cycle) begin
      blocks_claimed -= blocks_returning.pop_front();
      void'(blocks_return_at.pop_front());
    end
  end


  // ===========================================================================
  // Expected outcome of a frame once its verdict and end are known
  // ===========================================================================

  function automatic void decide(rx_frame frame);
    count_event_t event_expected;
    event_expected.func = frame.verdict.func;
    if (frame.error || frame.length > MAX_FRAME_BYTES) begin
      event_expected.counter = CNT_DROP_MAC_ERROR;
    end else if (frame.overflow) begin
      event_expected.counter = CNT_DROP_OVERFLOW;
      overflow_drops++;
    end else if (frame.verdict.kind == ACT_FORWARD) begin
      event_expected.counter = CNT_RX_FORWARDED;
      forward_expected.push_back(frame);
    end else if (frame.verdict.kind == ACT_DELIVER) begin
      // A function past FUNCS has no share in a reduced port
      if (int'(frame.verdict.func) >= FUNCS) begin
        event_expected.counter = CNT_DROP_OVERFLOW;
      end else if (mode == MODE_CAP && held_model[frame.verdict.func] > CAP_BLOCKS &&
          frame.verdict.func == CAP_FUNC) begin
        event_expected.counter = CNT_DROP_OVERFLOW;
        cap_drops++;
      end else begin
        held_model[frame.verdict.func] += frame.blocks;
        deliver_expected[frame.verdict.func].push_back(frame);
        return;
      end
    end else begin
      event_expected.counter = frame.verdict.reason;
    end
    count_expected.push_back(event_expected);
    if (event_expected.counter != CNT_RX_FORWARDED) claim_return(frame.blocks);
  endfunction

  // ===========================================================================
  // Parser side: beats must match the frames sent, then a verdict is planned
  // ===========================================================================

  rx_frame parser_frame;
  int      parser_beat_index;

  function automatic verdict_t random_verdict();
    verdict_t choice;
    int pick;
    counter_e drop_reasons[5] = '{
      CNT_DROP_MALFORMED,
      CNT_DROP_NO_INSTANCE,
      CNT_DROP_FLOW,
      CNT_DROP_ACL,
      CNT_DROP_VF_DISABLED
    };
    choice.func   = FUNC_W'($urandom_range(NUM_FUNC - 1));
    choice.queue  = LOCAL_QUEUE_W'($urandom());
    choice.reason = drop_reasons[$urandom_range(4)];
    pick          = $urandom_range(99);
    if (refuse_allowed) pick = 99;
    if (verdict_deliver_only != 0) begin
      choice.kind = ACT_DELIVER;
      choice.func = FUNC_W'($urandom_range(FUNCS - 1));
      if (mode == MODE_CAP) choice.func = FUNC_W'(($urandom_range(3) == 0) ? 1 : CAP_FUNC);
      if (mode == MODE_STOP) choice.func = FUNC_W'($urandom_range(STOP_FUNC, STOP_FUNC + 3));
    end else if (mode == MODE_LINE) begin
      choice.kind = (pick < 50) ? ACT_FORWARD : ACT_DELIVER;
    end else if (pick < 40) begin
      choice.kind = ACT_DELIVER;
    end else if (pick < 75) begin
      choice.kind = ACT_FORWARD;
    end else begin
      choice.kind = ACT_DROP;
    end
    return choice;
  endfunction

  always @(posedge clk) begin
    if (rst_n && parser_beat_valid) begin
      if (parser_sof) begin
        check(parser_frame == null, "start of frame inside a frame at the parser");
        // Frames refused for lack of a record never reach the parser
        while (refuse_allowed && parser_expected.size() != 0 &&
               parser_expected[0].beats[0] != parser_beat.data) begin
          void'(parser_expected.pop_front());
          refused_expected++;
          refused_seen++;
        end
        if (parser_expected.size() == 0) begin
          check(1'b0, "frame at the parser that was not sent");
        end else begin
          parser_frame = parser_expected.pop_front();
          if (refuse_allowed) records_accepted++;
        end
        parser_beat_index = 0;
      end
      if (parser_frame != null) begin
        int                    beats;
        int                    tail;
        logic [BEAT_BYTES-1:0] keep;
        beats = parser_frame.beats.size();
        tail  = parser_frame.length - (beats - 1) * BEAT_BYTES;
        keep  = (parser_beat_index == beats - 1) ? BEAT_BYTES'((65'(1) << tail) - 1) : '1;
        check(parser_beat_index < beats, $sformatf(
              "frame %0d: extra beat at the parser", parser_frame.id));
        if (parser_beat_index < beats) begin
          check(
            parser_beat.data == parser_frame.beats[parser_beat_index] &&
                    parser_beat.keep == keep &&
                    parser_beat.last == (parser_beat_index == beats - 1),
            $sformatf("frame %0d beat %0d differs at the parser", parser_frame.id, parser_beat_index
            ));
        end
        if (parser_beat_index == 2 || (parser_beat_index < 2 && parser_beat.last)) begin
          longint due;
          parser_frame.verdict = random_verdict();
          due                  = cycle + $urandom_range(2, 40);
          if (due <= last_verdict_due) due = last_verdict_due + 1;
          last_verdict_due = due;
          verdict_pending.push_back(parser_frame);
          verdict_due.push_back(due);
        end
        if (parser_beat.last) begin
          decide(parser_frame);
          parser_frame = null;
        end
        parser_beat_index++;
      end
    end
  end

  // Verdicts in frame order, no ready
  always @(negedge clk) begin
    verdict_valid = 1'b0;
    verdict       = '0;
    if (rst_n && !verdict_hold && verdict_pending.size() != 0 && verdict_due[0] <= cycle) begin
      rx_frame frame;
      frame = verdict_pending.pop_front();
      void'(verdict_due.pop_front());
      verdict_valid = 1'b1;
      verdict       = frame.verdict;
    end
  end

  // ===========================================================================
  // Count events
  // ===========================================================================

  always @(negedge clk) count_ready = ($urandom_range(99) < stats_ready_percent);

  always @(posedge clk) begin
    if (rst_n && count_valid && count_ready) begin
      counts_checked++;
      if (count_expected.size() != 0 && count == count_expected[0]) begin
        void'(count_expected.pop_front());
      end else if (count.func == FUNC_W'(PF_FUNC) && count.counter == CNT_DROP_MAC_ERROR &&
                   orphans_expected != 0) begin
        orphans_expected--;
      end else if (count.func == FUNC_W'(PF_FUNC) && count.counter == CNT_DROP_OVERFLOW &&
                   refused_expected != 0) begin
        refused_expected--;
        refused_counted++;
      end else begin
        check(1'b0, $sformatf(
              "count event %p, %0d expected, orphans %0d",
              count,
              count_expected.size(),
              orphans_expected
              ));
      end
    end
  end

  // ===========================================================================
  // Forwarding to the peer
  // ===========================================================================

  rx_frame forward_frame;
  int      forward_beat_index;

  always @(negedge clk) fwd_out_ready = ($urandom_range(99) < peer_ready_percent);

  always @(posedge clk) begin
    if (rst_n && fwd_out_valid && dut_fwd_out_ready) begin
      if (forward_frame == null) begin
        if (forward_expected.size() == 0) begin
          check(1'b0, "forwarded beat with no forwarded frame due");
        end else begin
          forward_frame      = forward_expected.pop_front();
          forward_beat_index = 0;
          if (loopback) begin
            tx_frame looped;
            looped        = new();
            looped.length = forward_frame.length;
            looped.beats  = forward_frame.beats;
            peer_sent.push_back(looped);
          end
        end
      end
      if (forward_frame != null) begin
        int beats;
        int tail;
        beats = forward_frame.beats.size();
        tail  = forward_frame.length - (beats - 1) * BEAT_BYTES;
        check(
          fwd_out_beat.data == forward_frame.beats[forward_beat_index] &&
                  fwd_out_beat.last == (forward_beat_index == beats - 1) &&
                  fwd_out_beat.keep == ((forward_beat_index == beats - 1) ?
                                        BEAT_BYTES'((65'(1) << tail) - 1) : '1),
          $sformatf("frame %0d forwarded beat %0d differs", forward_frame.id, forward_beat_index));
        forward_beat_index++;
        if (fwd_out_beat.last || forward_beat_index == beats) begin
          claim_return(forward_frame.blocks);
          forwards_checked++;
          forward_frame = null;
        end
      end
    end
  end

  // ===========================================================================
  // RX DMA model: reads through the read port and releases out of order
  // ===========================================================================

  class dma_context;
    rx_frame frame;
    int      block;
    int      next_beat;
    bit      waiting;
    bit      done;
    longint  release_at;
    int      first_block;
  endclass

  dma_context dma_active    [$];
  dma_context dma_read_owner[$];
  int         dma_read_beat [$];
  dma_context dma_read_offer;
  int unsigned dma_reads_refused;

  // RX DMA stops taking a few functions now and then, as at their context
  // caps, and takes a frame only of a function that it takes
  int func_stop_percent;

  bit func_stop_hold;

  always @(negedge clk) begin
    if (!rst_n) begin
      dmarx_func_ready = '1;
    end else if (func_stop_hold) begin
      dmarx_func_ready            = '1;
      dmarx_func_ready[STOP_FUNC] = 1'b0;
    end else if (func_stop_percent == 0) begin
      dmarx_func_ready = '1;
    end else if ($urandom_range(99) < func_stop_percent) begin
      dmarx_func_ready[$urandom_range(NUM_FUNC - 1)] = 1'b0;
    end else if ($urandom_range(99) < func_stop_percent) begin
      dmarx_func_ready = '1;
    end
    dmarx_frame_ready = dmarx_frame_valid && ($urandom_range(99) < dma_ready_percent) &&
        dmarx_func_ready[dmarx_frame.func];
  end

  always @(posedge clk) begin
    if (rst_n && dmarx_frame_valid && dmarx_frame_ready) begin
      dma_context context_new;
      if (deliver_expected[dmarx_frame.func].size() == 0) begin
        check(1'b0, $sformatf("delivered frame with none due: %p", dmarx_frame));
      end else begin
        rx_frame frame;
        frame = deliver_expected[dmarx_frame.func].pop_front();
        check(
          dmarx_frame.func == frame.verdict.func && dmarx_frame.queue == frame.verdict.queue &&
                  dmarx_frame.length == FRAME_LEN_W'(frame.length),
          $sformatf(
          "frame %0d delivered as %p, expected func %0d queue %0d length %0d",
          frame.id,
          dmarx_frame,
          frame.verdict.func,
          frame.verdict.queue,
          frame.length
          ));
        context_new             = new();
        context_new.frame       = frame;
        context_new.block       = dmarx_frame.block;
        context_new.first_block = dmarx_frame.block;
        context_new.next_beat   = 0;
        context_new.waiting     = 1'b0;
        context_new.done        = 1'b0;
        dma_active.push_back(context_new);
      end
    end
  end

  // Read data, two cycles after each read
  always @(posedge clk) begin
    if (rst_n && dmarx_rd_data_valid) begin
      if (dma_read_owner.size() == 0) begin
        check(1'b0, "read data with no read");
      end else begin
        dma_context owner;
        int         beat_index;
        owner      = dma_read_owner.pop_front();
        beat_index = dma_read_beat.pop_front();
        check(dmarx_rd_data == owner.frame.beats[beat_index], $sformatf(
              "frame %0d delivered beat %0d differs", owner.frame.id, beat_index));
        if (beat_index % BLOCK_BEATS == BLOCK_BEATS - 1) begin
          owner.block = dmarx_rd_next_block;
        end
        owner.waiting = 1'b0;
        if (beat_index == owner.frame.beats.size() - 1) begin
          owner.done       = 1'b1;
          owner.release_at = cycle + $urandom_range(0, dma_release_max);
          delivers_checked++;
        end
      end
    end
  end

  // One read or one release per cycle, from a random context
  always @(negedge clk) begin
    dmarx_rd_valid      = 1'b0;
    dmarx_rd_addr       = '0;
    dmarx_release_valid = 1'b0;
    dmarx_release_block = '0;
    if (rst_n && dma_active.size() != 0) begin
      int pick;
      pick = $urandom_range(dma_active.size() - 1);
      if (dma_active[pick].done) begin
        if (dma_release_enable && dma_active[pick].release_at <= cycle) begin
          dmarx_release_valid = 1'b1;
          dmarx_release_block = PKT_BLOCK_W'(dma_active[pick].first_block);
          held_model[dma_active[pick].frame.verdict.func] -= dma_active[pick].frame.blocks;
          claim_return(dma_active[pick].frame.blocks);
          dma_active.delete(pick);
        end
      end else if (!dma_active[pick].waiting && ($urandom_range(99) < dma_read_percent)) begin
        // A new block's address is known only from the previous block's reply
        dmarx_rd_valid      = 1'b1;
        dmarx_rd_addr.block = PKT_BLOCK_W'(dma_active[pick].block);
        dmarx_rd_addr.beat  = 2'(dma_active[pick].next_beat % BLOCK_BEATS);
        dma_read_offer      = dma_active[pick];
      end
    end
  end

  // A read counts only when the port takes it
  always @(posedge clk) begin
    if (rst_n && dmarx_rd_valid) begin
      if (dmarx_rd_ready) begin
        dma_read_offer.waiting = 1'b1;
        dma_read_owner.push_back(dma_read_offer);
        dma_read_beat.push_back(dma_read_offer.next_beat);
        dma_read_offer.next_beat++;
      end else begin
        dma_reads_refused++;
      end
    end
  end

  // ===========================================================================
  // TX sources and MAC TX
  // ===========================================================================

  logic    host_ready_q;
  logic    fwd_in_ready_q;
  tx_frame host_sent       [$];
  tx_frame peer_sent       [$];
  tx_frame host_current;
  tx_frame peer_current;
  int      host_beat_index;
  int      peer_beat_index;

  function automatic axis_beat_t tx_beat(tx_frame frame, int index);
    axis_beat_t result;
    int         beats;
    int         tail;
    beats       = frame.beats.size();
    tail        = frame.length - (beats - 1) * BEAT_BYTES;
    result.data = frame.beats[index];
    result.last = (index == beats - 1);
    result.keep = result.last ? BEAT_BYTES'((65'(1) << tail) - 1) : '1;
    result.user = 1'b0;
    return result;
  endfunction

  // Both sources send each frame without gaps once started
  always @(negedge clk) begin
    if (!rst_n) begin
      host_valid   = 1'b0;
      fwd_in_valid = 1'b0;
      host_current = null;
      peer_current = null;
    end else begin
      if (host_valid && host_ready_q) begin
        host_beat_index++;
        if (host_beat_index == host_current.beats.size()) host_current = null;
      end
      if (fwd_in_valid && fwd_in_ready_q) begin
        peer_beat_index++;
        if (peer_beat_index == peer_current.beats.size()) peer_current = null;
      end
      if (host_current == null && tx_sources_enable && $urandom_range(99) < 3) begin
        host_current = new();
        host_current.fill($urandom_range(60, 1500));
        host_beat_index = 0;
        host_sent.push_back(host_current);
      end
      if (peer_current == null && tx_sources_enable && !loopback && $urandom_range(99) < 2) begin
        peer_current = new();
        peer_current.fill($urandom_range(60, 1500));
        peer_beat_index = 0;
        peer_sent.push_back(peer_current);
      end
      host_valid   = (host_current != null);
      fwd_in_valid = (peer_current != null);
      if (host_current != null) host_beat = tx_beat(host_current, host_beat_index);
      if (peer_current != null) fwd_in_beat = tx_beat(peer_current, peer_beat_index);
    end
  end

  always @(posedge clk) begin
    host_ready_q   <= host_ready;
    fwd_in_ready_q <= fwd_in_ready;
  end

  always @(negedge clk) mac_tx_tready = ($urandom_range(99) < mac_ready_percent);

  tx_frame mac_frame;
  int      mac_beat_index;
  bit      mac_from_peer;

  // Strict priority. Both inputs pass a two-entry FIFO, and the TX mux picks
  // the next frame a cycle before its first beat shows on MAC TX. A host
  // frame may therefore start only if no forwarded frame was offered at the
  // port two cycles or more before that beat shows.
  longint  peer_offered[$];
  bit      peer_in_frame;
  bit      peer_offer_open;
  bit      mac_boundary;

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_frame = null;
      peer_offered.delete();
      peer_in_frame   = 1'b0;
      peer_offer_open = 1'b0;
      mac_boundary    = 1'b1;
    end else begin
      if (mac_tx_tvalid && mac_boundary) begin
        if (host_sent.size() != 0 && tx_beat(
            host_sent[0], 0
          ) == {mac_tx_tdata, mac_tx_tkeep, mac_tx_tlast, 1'b0}) begin
          check(peer_offered.size() == 0 || peer_offered[0] + 2 > cycle,
                "host frame started while a forwarded frame waited");
        end else if (peer_offered.size() != 0) begin
          void'(peer_offered.pop_front());
        end
      end
      mac_boundary = !mac_tx_tvalid || (mac_tx_tready && mac_tx_tlast);
      if (dut_fwd_in_valid && !peer_in_frame && !peer_offer_open) begin
        peer_offered.push_back(cycle);
        peer_offer_open = 1'b1;
      end
      if (dut_fwd_in_valid && fwd_in_ready) begin
        peer_offer_open = 1'b0;
        peer_in_frame   = !dut_fwd_in_beat.last;
      end

      check(!mac_tx_tuser || !mac_tx_tvalid, "MAC TX abort raised");
      if (mac_frame != null && !mac_tx_tvalid) begin
        check(1'b0, "idle beat inside a frame on MAC TX");
      end
      if (mac_tx_tvalid && mac_tx_tready) begin
        if (mac_frame == null) begin
          if (peer_sent.size() != 0 && tx_beat(
              peer_sent[0], 0
            ) == {mac_tx_tdata, mac_tx_tkeep, mac_tx_tlast, 1'b0}) begin
            mac_frame     = peer_sent.pop_front();
            mac_from_peer = 1'b1;
          end else if (host_sent.size() != 0 && tx_beat(
              host_sent[0], 0
            ) == {mac_tx_tdata, mac_tx_tkeep, mac_tx_tlast, 1'b0}) begin
            mac_frame     = host_sent.pop_front();
            mac_from_peer = 1'b0;
          end else begin
            check(1'b0, "MAC TX frame is the next frame of neither source");
          end
          mac_beat_index = 0;
        end
        if (mac_frame != null) begin
          check(tx_beat(mac_frame, mac_beat_index
                ) == {mac_tx_tdata, mac_tx_tkeep, mac_tx_tlast, 1'b0}, $sformatf(
                "MAC TX beat %0d differs (%s frame)",
                mac_beat_index,
                mac_from_peer ? "forwarded" : "host"
                ));
          mac_beat_index++;
          if (mac_tx_tlast) begin
            if (mac_from_peer) peer_frames_checked++;
            else host_frames_checked++;
            mac_frame = null;
          end
        end
      end
    end
  end

  function automatic void flush_models();
    parser_expected.delete();
    verdict_pending.delete();
    verdict_due.delete();
    count_expected.delete();
    forward_expected.delete();
    foreach (deliver_expected[f]) deliver_expected[f].delete();
    blocks_returning.delete();
    blocks_return_at.delete();
    blocks_claimed   = 0;
    last_verdict_due = 0;
    orphans_expected = 0;
    refused_expected = 0;
    parser_frame     = null;
    forward_frame    = null;
    dma_active.delete();
    dma_read_owner.delete();
    dma_read_beat.delete();
    host_sent.delete();
    peer_sent.delete();
    foreach (held_model[f]) held_model[f] = 0;
    free_model = BLOCKS;
  endfunction

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic reg_write(int func, logic [19:0] offset, logic [63:0] data);
    @(negedge clk);
    reg_req_valid       = 1'b1;
    reg_req             = '0;
    reg_req.write       = 1'b1;
    reg_req.offset      = offset;
    reg_req.byte_enable = '1;
    reg_req.wdata       = data;
    reg_req.func        = FUNC_W'(func);
    @(negedge clk);
    reg_req_valid = 1'b0;
  endtask

  task automatic reg_read(logic [19:0] offset, logic [63:0] expected, string name);
    int wait_cycles;
    @(negedge clk);
    reg_req_valid       = 1'b1;
    reg_req             = '0;
    reg_req.offset      = offset;
    reg_req.byte_enable = '1;
    @(negedge clk);
    reg_req_valid = 1'b0;
    wait_cycles   = 1;
    while (!reg_rsp_valid && wait_cycles < REG_READ_MAX_CYCLES) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(reg_rsp_valid, $sformatf("%s: no read response", name));
    check(reg_rsp.rdata == expected, $sformatf(
          "%s reads %0h, expected %0h", name, reg_rsp.rdata, expected));
    reg_reads_checked++;
  endtask

  function automatic logic [19:0] port_offset(int offset);
    return (PORT_INDEX == 0 ? PF_PORT0_BASE : PF_PORT1_BASE) + 20'(offset);
  endfunction

  // ===========================================================================
  // MAC RX driver
  // ===========================================================================

  int next_id;

  task automatic mac_idle();
    mac_rx_tvalid = 1'b0;
    mac_rx_tuser  = '0;
    mac_rx_tlast  = 1'b0;
    @(negedge clk);
  endtask

  // Sends one frame. Beats from cut_at on are sent with rst_n low for
  // reset_cycles cycles, and the rest form a tail without a start.
  task automatic send_frame(rx_frame frame, int beat_gap_percent, int cut_at = -1,
                            int reset_cycles = 0);
    int beats;
    int tail;
    bit tail_seen;
    beats     = frame.beats.size();
    tail      = frame.length - (beats - 1) * BEAT_BYTES;
    tail_seen = 1'b0;
    parser_expected.push_back(frame);
    if (cut_at < 0) frames_sent++;
    for (int i = 0; i < beats; i++) begin
      if (i != 0) begin
        while ($urandom_range(99) < beat_gap_percent) mac_idle();
      end
      if (i == cut_at) begin
        rst_n = 1'b0;
        flush_models();
      end
      mac_rx_tvalid                 = 1'b1;
      mac_rx_tdata                  = frame.beats[i];
      mac_rx_tlast                  = (i == beats - 1);
      mac_rx_tkeep                  = mac_rx_tlast ? BEAT_BYTES'((65'(1) << tail) - 1) : '1;
      mac_rx_tuser                  = '0;
      mac_rx_tuser[MAC_RX_USER_SOF] = (i == 0);
      mac_rx_tuser[MAC_RX_USER_ERR] = mac_rx_tlast && frame.error;
      if (cut_at >= 0 && i >= cut_at + reset_cycles) begin
        if (!rst_n) parser_expected.delete();
        rst_n = 1'b1;
        if (!tail_seen) begin
          tail_seen = 1'b1;
          orphans_expected++;
          orphans_sent++;
        end
      end
      @(negedge clk);
    end
    mac_rx_tvalid = 1'b0;
    mac_rx_tlast  = 1'b0;
    mac_rx_tuser  = '0;
    rst_n         = 1'b1;
  endtask

  function automatic rx_frame new_frame(int length, bit error);
    rx_frame frame;
    frame       = new();
    frame.id    = next_id++;
    frame.error = error;
    frame.fill(length);
    return frame;
  endfunction

  task automatic wait_quiet(int cycles_max);
    int waited;
    waited = 0;
    while ((parser_expected.size() != 0 || verdict_pending.size() != 0 ||
            count_expected.size() != 0 || forward_expected.size() != 0 ||
            forward_frame != null || (dma_release_enable && dma_active.size() != 0) ||
            (dma_ready_percent != 0 && deliver_count() != 0) ||
            parser_frame != null || orphans_expected != 0 || refused_expected != 0) &&
           waited < cycles_max) begin
      @(negedge clk);
      waited++;
    end
    repeat (50) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic with the buffer kept from overflowing
  // ---------------------------------------------------------------------------

  task automatic run_random(int frame_count);
    rx_choice choice;
    choice            = new();
    choice.max_length = LONG_FRAME_BYTES;
    for (int n = 0; n < frame_count; n++) begin
      rx_frame frame;
      if (!choice.randomize()) check(1'b0, "randomize failed");
      // A few frames run past the maximum length
      if (choice.length > MAX_FRAME_BYTES && $urandom_range(3) != 0) begin
        choice.length = MAX_FRAME_BYTES;
      end
      frame = new_frame(choice.length, choice.error);
      while (blocks_claimed + frame.blocks > BLOCKS - 8) @(negedge clk);
      blocks_claimed += frame.blocks;
      repeat (choice.gap) mac_idle();
      // Now and then a tail without a start, as after a reset
      if ($urandom_range(99) < 2) begin
        rx_frame orphan;
        orphan = new_frame($urandom_range(130, 400), 1'b0);
        orphan.beats.delete(0);
        orphan.length -= BEAT_BYTES;
        orphans_expected++;
        orphans_sent++;
        for (int i = 0; i < orphan.beats.size(); i++) begin
          mac_rx_tvalid = 1'b1;
          mac_rx_tdata  = orphan.beats[i];
          mac_rx_tlast  = (i == orphan.beats.size() - 1);
          mac_rx_tkeep  = '1;
          mac_rx_tuser  = '0;
          @(negedge clk);
        end
        mac_idle();
      end
      send_frame(frame, choice.beat_gap_percent);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Line rate: forwarding and RX DMA on one buffer read port
  // ---------------------------------------------------------------------------

  // MAC RX sends each frame's beats back to back and then idles for the rest
  // of its 100 Gb/s slot (frame plus 20 bytes of preamble and gap, 0.036
  // cycles a byte at 450 MHz). Half the frames are forwarded into this port's
  // own MAC TX and half are read by RX DMA at one read a cycle.
  task automatic run_line(int frame_count);
    longint start_cycle;
    loopback           = 1'b1;
    dma_ready_percent  = 100;
    dma_read_percent   = 100;
    dma_release_max    = 20;
    stats_ready_percent = 100;
    mac_ready_percent  = 100;
    start_cycle        = cycle;
    line_bytes         = 0;
    for (int n = 0; n < frame_count; n++) begin
      rx_frame frame;
      int      length;
      int      slot;
      case ($urandom_range(2))
        0:       length = $urandom_range(60, 128);
        1:       length = $urandom_range(129, 1500);
        default: length = $urandom_range(1501, (ROOM_BYTES < 9000) ? ROOM_BYTES : 9000);
      endcase
      // Half of the run with a MAC TX that holds tready low now and then
      if (n == frame_count / 2) mac_ready_percent = 80;
      frame = new_frame(length, 1'b0);
      while (blocks_claimed + frame.blocks > BLOCKS - 8) @(negedge clk);
      blocks_claimed += frame.blocks;
      slot = ((length + 20) * 36 + 999) / 1000;
      send_frame(frame, 0);
      repeat (slot - frame.beats.size()) mac_idle();
      line_bytes += length;
    end
    line_cycles = cycle - start_cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Frame records full: count events stalled, minimum frames at line rate
  // ---------------------------------------------------------------------------

  // Verdicts are held back, as by a stalled classifier, and count events
  // cannot leave. The first BLOCKS frames take a record and a block each, and
  // every later frame is refused until verdicts flow again.
  task automatic run_records(int frame_count);
    refuse_allowed      = 1'b1;
    records_accepted    = 0;
    verdict_hold        = 1'b1;
    dma_ready_percent   = 0;
    stats_ready_percent = 0;
    for (int n = 0; n < frame_count; n++) begin
      send_frame(new_frame(60, 1'b0), 0);
      repeat (3) mac_idle();
    end
    wait_quiet_parser(2000);
    // Close the run: frames never seen at the parser were refused too
    while (parser_expected.size() != 0) begin
      void'(parser_expected.pop_front());
      refused_expected++;
      refused_seen++;
    end
    reg_read(port_offset('h400), 64'(BLOCKS), "PB_STATUS with records full");
    check(records_accepted == BLOCKS, $sformatf(
          "%0d frames took a record, expected %0d", records_accepted, BLOCKS));
    verdict_hold        = 1'b0;
    stats_ready_percent = 80;
    dma_ready_percent   = 70;
    wait_quiet(50000);
    reg_read(port_offset('h400), 64'(0), "PB_STATUS after the records drain");
    refuse_allowed = 1'b0;
    // The port takes ordinary traffic again
    run_random(100);
  endtask

  task automatic wait_quiet_parser(int cycles_max);
    int waited;
    waited = 0;
    while ((parser_frame != null || mac_rx_tvalid) && waited < cycles_max) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // One function stopped at RX DMA, the others delivered past it
  // ---------------------------------------------------------------------------

  task automatic run_stop(int frame_count);
    int others_left;
    verdict_deliver_only = 1;
    dma_ready_percent    = 100;
    func_stop_hold       = 1'b1;
    for (int n = 0; n < frame_count; n++) begin
      send_frame(new_frame($urandom_range(60, 300), 1'b0), 0);
      repeat (3) mac_idle();
    end
    repeat (200) @(negedge clk);
    others_left = 0;
    for (int f = STOP_FUNC + 1; f <= STOP_FUNC + 3; f++) others_left += deliver_expected[f].size();
    check(others_left == 0 && deliver_expected[STOP_FUNC].size() != 0, $sformatf(
          "with function %0d stopped: %0d of its frames wait, %0d of other functions",
          STOP_FUNC,
          deliver_expected[STOP_FUNC].size(),
          others_left
          ));
    stop_waiting = deliver_expected[STOP_FUNC].size();
    func_stop_hold = 1'b0;
    wait_quiet(50000);
    verdict_deliver_only = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Buffer full: delivered frames are held until every block is taken
  // ---------------------------------------------------------------------------

  task automatic run_overflow();
    dma_ready_percent    = 0;
    dma_release_enable   = 1'b0;
    verdict_deliver_only = 1;
    free_model           = BLOCKS;
    while (overflow_drops < 4) begin
      rx_frame frame;
      frame = new_frame($urandom_range(60, 3000), 1'b0);
      if (frame.blocks > free_model) begin
        frame.overflow = 1'b1;
      end else begin
        free_model -= frame.blocks;
      end
      send_frame(frame, 0);
      wait_quiet(2000);
      reg_read(port_offset('h400), 64'(BLOCKS - free_model), "PB_STATUS");
    end
    dma_ready_percent  = 60;
    dma_release_enable = 1'b1;
    wait_quiet(50000);
    reg_read(port_offset('h400), 64'(0), "PB_STATUS after release");
    verdict_deliver_only = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Share of one function
  // ---------------------------------------------------------------------------

  task automatic run_cap();
    reg_read(port_offset(CAP_FUNC * 8), 64'(PKT_BLOCKS), "PB_CAP reset value");
    reg_write(0, port_offset(CAP_FUNC * 8), 64'(CAP_BLOCKS));
    reg_read(port_offset(CAP_FUNC * 8), 64'(CAP_BLOCKS), "PB_CAP");
    dma_ready_percent    = 0;
    dma_release_enable   = 1'b0;
    verdict_deliver_only = 1;
    for (int n = 0; n < 24; n++) begin
      send_frame(new_frame($urandom_range(60, 700), 1'b0), 0);
      wait_quiet(2000);
    end
    dma_ready_percent  = 60;
    dma_release_enable = 1'b1;
    wait_quiet(50000);
    reg_read(port_offset('h400), 64'(0), "PB_STATUS after release");
    verdict_deliver_only    = 0;
    // PF FLR returns the share to its reset value
    cfg_func_ctrl.reset_req = '1;
    repeat (3) @(negedge clk);
    check(reset_ack == '1, "function reset not acknowledged");
    cfg_func_ctrl.reset_req = '0;
    repeat (3) @(negedge clk);
    check(reset_ack == '0, "reset acknowledge held after the request");
    reg_read(port_offset(CAP_FUNC * 8), 64'(PKT_BLOCKS), "PB_CAP after PF FLR");
  endtask

  // ---------------------------------------------------------------------------
  // Resets: a frame cut by reset, and a frame in the first cycle after one
  // ---------------------------------------------------------------------------

  task automatic run_resets();
    for (int round = 0; round < 6; round++) begin
      rx_frame frame;
      run_random(20);
      frame = new_frame($urandom_range(400, 2000), 1'b0);
      send_frame(frame, 0, 1 + round % 3, 1 + round % 2);
      // The first cycle after the tail is a normal cycle
      send_frame(new_frame(64, 1'b0), 0);
      first_cycle_frames++;
      run_random(10);
      // A reset between frames, then a frame in the first cycle after it
      wait_quiet(20000);
      check(
        count_expected.size() == 0 && deliver_count() == 0 &&
                forward_expected.size() == 0 && orphans_expected == 0,
        $sformatf(
        "round %0d: outcomes missing before the reset (counts %0d, orphans %0d)",
        round,
        count_expected.size(),
        orphans_expected
        ));
      rst_n = 1'b0;
      flush_models();
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      send_frame(new_frame(60 + round, round == 3), 0);
      first_cycle_frames++;
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    automatic int frame_count = 400;
    automatic int mode_value = 0;
    void'($value$plusargs("FRAMES=%d", frame_count));
    void'($value$plusargs("MODE=%d", mode_value));
    mode                 = mode_e'(mode_value);

    errors               = 0;
    cycle                = 0;
    frames_sent          = 0;
    orphans_sent         = 0;
    counts_checked       = 0;
    forwards_checked     = 0;
    delivers_checked     = 0;
    host_frames_checked  = 0;
    peer_frames_checked  = 0;
    overflow_drops       = 0;
    cap_drops            = 0;
    first_cycle_frames   = 0;
    reg_reads_checked    = 0;
    next_id              = 0;
    dma_ready_percent    = 70;
    dma_read_percent     = 60;
    dma_release_max      = 300;
    func_stop_percent    = (mode == MODE_RANDOM) ? 5 : 0;
    dma_reads_refused    = 0;
    loopback             = 1'b0;
    refuse_allowed       = 1'b0;
    verdict_hold         = 1'b0;
    func_stop_hold       = 1'b0;
    stop_waiting         = 0;
    refused_seen         = 0;
    refused_counted      = 0;
    records_accepted     = 0;
    line_bytes           = 0;
    line_cycles          = 0;
    dma_release_enable   = 1'b1;
    verdict_deliver_only = 0;
    stats_ready_percent  = 80;
    peer_ready_percent   = 75;
    mac_ready_percent    = 70;
    tx_sources_enable    = (mode == MODE_RANDOM) || (mode == MODE_LINE);
    flush_models();

    mac_rx_tvalid = 1'b0;
    mac_rx_tdata  = '0;
    mac_rx_tkeep  = '0;
    mac_rx_tlast  = 1'b0;
    mac_rx_tuser  = '0;
    cfg_func_ctrl = '0;
    reg_req       = '0;
    reg_req_valid = 1'b0;
    rst_n         = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (mode)
      MODE_OVERFLOW: run_overflow();
      MODE_CAP:      run_cap();
      MODE_RESET:    run_resets();
      MODE_LINE:     run_line(frame_count);
      MODE_RECORDS:  run_records(frame_count);
      MODE_STOP:     run_stop(frame_count);
      default: begin
        // Quiesce and reset acknowledges follow their requests
        cfg_func_ctrl.quiesce_req[5] = 1'b1;
        repeat (2) @(negedge clk);
        check(quiesce_ack[5] && quiesce_ack[4:0] == '0, "quiesce not acknowledged");
        cfg_func_ctrl.quiesce_req[5] = 1'b0;
        run_random(frame_count);
      end
    endcase
    tx_sources_enable = 1'b0;
    wait_quiet(200000);
    repeat (400) @(negedge clk);

    check(
      parser_expected.size() == 0 && count_expected.size() == 0 &&
              forward_expected.size() == 0 && deliver_count() == 0 &&
              dma_active.size() == 0 && orphans_expected == 0,
      $sformatf(
      {
        "outcomes missing: parser %0d, counts %0d, forwards %0d, deliveries %0d, ",
        "dma %0d, orphans %0d"
      },
      parser_expected.size(),
      count_expected.size(),
      forward_expected.size(),
      deliver_count(),
      dma_active.size(),
      orphans_expected
      ));
    check(host_sent.size() == 0 && peer_sent.size() == 0 && mac_frame == null, $sformatf(
          "MAC TX frames missing: host %0d, forwarded %0d", host_sent.size(), peer_sent.size()));

    $display("mode %0d: frames %0d, orphans %0d, count events %0d, forwarded %0d, delivered %0d",
             mode, frames_sent, orphans_sent, counts_checked, forwards_checked, delivers_checked);
    $display("MAC TX host %0d, forwarded %0d; overflow drops %0d, share drops %0d",
             host_frames_checked, peer_frames_checked, overflow_drops, cap_drops);
    $display("frames in the first cycle after a reset %0d, register reads %0d", first_cycle_frames,
             reg_reads_checked);
    $display("RX DMA reads held off by forwarding %0d", dma_reads_refused);
    $display("frames refused for lack of a record %0d, counted %0d", refused_seen, refused_counted);
    $display("frames waiting behind a stopped function %0d", stop_waiting);
    if (mode == MODE_LINE) begin
      $display("MAC RX %0d bytes in %0d cycles, %0.1f Gb/s at 450 MHz", line_bytes, line_cycles,
               real'(line_bytes) * 8.0 * 0.45 / real'(line_cycles));
    end

    if (errors == 0 && frames_sent != 0 && (counts_checked != 0 || mode == MODE_STOP) &&
        delivers_checked != 0 &&
        (mode != MODE_RANDOM || (forwards_checked != 0 && host_frames_checked != 0 &&
                                  peer_frames_checked != 0 && orphans_sent != 0)) &&
        (mode != MODE_OVERFLOW || overflow_drops != 0) &&
        (mode != MODE_CAP || cap_drops != 0) &&
        (mode != MODE_RESET || (orphans_sent != 0 && first_cycle_frames != 0)) &&
        (mode != MODE_LINE || (forwards_checked != 0 && peer_frames_checked == forwards_checked &&
                               host_frames_checked != 0 && dma_reads_refused != 0)) &&
        (mode != MODE_RECORDS || (refused_seen != 0 && refused_counted == refused_seen)) &&
        (mode != MODE_STOP || stop_waiting != 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    automatic longint limit = 3000000;
    void'($value$plusargs("WATCHDOG=%d", limit));
    wait (cycle >= limit);
    $error("watchdog: no end after %0d cycles", limit);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
