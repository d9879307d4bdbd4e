// =============================================================================
// hep_irq.sv : MSI-X tables, messages and fault queue
// =============================================================================

module hep_irq
  import hep_pkg::*;
  import hep_irq_pkg::*;
#(
  parameter int VFS = NUM_VF
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  func_ctrl_t                  cfg_func_ctrl,
  output logic         [NUM_FUNC-1:0] irq_cfg_quiesce_ack,
  output logic         [NUM_FUNC-1:0] irq_cfg_reset_ack,
  output logic                        irq_tlptx_req_valid,
  output egress_req_t                 irq_tlptx_req,
  input  logic                        tlptx_irq_req_ready,
  output logic                        irq_tlptx_data_valid,
  output egress_data_t                irq_tlptx_data,
  input  logic                        tlptx_irq_data_ready,
  input  logic                        xlate_irq_fault_valid,
  input  fault_rec_t                  xlate_irq_fault,
  output logic                        irq_xlate_fault_ready,
  input  logic                        qmgr_irq_event_valid,
  input  irq_event_t                  qmgr_irq_event,
  output logic                        irq_qmgr_event_ready,
  input  logic                        mmio_irq_event_valid,
  input  irq_event_t                  mmio_irq_event,
  output logic                        irq_mmio_event_ready,
  input  reg_req_t                    mmio_reg_req,
  input  logic                        mmio_reg_req_valid,
  output logic                        reg_mmio_rsp_valid,
  output reg_rsp_t                    reg_mmio_rsp
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int ENTRY_COUNT = PF_VECTORS + VFS * VF_VECTORS;
  localparam int GROUP_SIZE = 32;
  localparam int GROUPS = (ENTRY_COUNT + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int IN_GROUP_W = $clog2(GROUP_SIZE);
  localparam int ENTRY_W = $clog2(ENTRY_COUNT);
  localparam int ENCODE_STAGES = 2;
  localparam int FQ_RECORD_BYTES = 16;

  localparam int VECTOR_FAULT = 0;

  localparam logic [19:0] PF_MSIX_TABLE_END = PF_MSIX_TABLE + 20'(PF_VECTORS * 16);
  localparam logic [12:0] VF_MSIX_TABLE_END = VF_MSIX_TABLE + 13'(VF_VECTORS * 16);


  // ===========================================================================
  // Entry numbering
  // ===========================================================================

  function automatic logic [FUNC_W-1:0] entry_func(logic [INDEX_W-1:0] index);
    if (index < INDEX_W'(PF_VECTORS)) begin
      return '0;
    end
    return FUNC_W'((index - INDEX_W'(PF_VECTORS)) >> $clog2(VF_VECTORS)) + 1'b1;
  endfunction

  function automatic logic [INDEX_W-1:0] entry_index(logic [FUNC_W-1:0] func,
                                                     logic [VECTOR_W-1:0] vector);
    if (func == '0) begin
      return INDEX_W'(vector);
    end
    return INDEX_W'(PF_VECTORS) + {func - 1'b1, 3'b000} + INDEX_W'(vector[2:0]);
  endfunction

  function automatic logic vector_exists(logic [FUNC_W-1:0] func, logic [VECTOR_W-1:0] vector);
    if (func == '0) begin
      return 1'b1;
    end
    return (func <= FUNC_W'(VFS)) && (vector < VECTOR_W'(VF_VECTORS));
  endfunction

  // ===========================================================================
  // Function controls
  // ===========================================================================

  // The unit works from a registered copy of the controls, acknowledges
  // included, because each bit fans out to every vector of its function and
  // the input arrives with a unit input's budget.
  // Bus Master Enable clear holds a function's vectors as Function Mask does.
  logic [NUM_FUNC-1:0] func_reset_q;
  logic [NUM_FUNC-1:0] func_quiesce_q;
  logic [NUM_FUNC-1:0] func_open_q;
  logic [NUM_FUNC-1:0] func_master_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_reset_q   <= '0;
      func_quiesce_q <= '0;
      func_open_q    <= '0;
      func_master_q  <= '0;
    end else begin
      func_reset_q   <= cfg_func_ctrl.reset_req;
      func_quiesce_q <= cfg_func_ctrl.quiesce_req;
      func_open_q    <= cfg_func_ctrl.msix_enable & ~cfg_func_ctrl.msix_mask
                      & cfg_func_ctrl.bus_master;
      func_master_q  <= cfg_func_ctrl.bus_master;
    end
  end

  // Expanded per entry
  logic [ENTRY_COUNT-1:0] entry_in_reset;
  logic [ENTRY_COUNT-1:0] entry_quiesce;
  logic [ENTRY_COUNT-1:0] entry_function_open;

  always_comb begin
    for (int e = 0; e < PF_VECTORS; e++) begin
      entry_in_reset[e]      = func_reset_q[PF_FUNC];
      entry_quiesce[e]       = func_quiesce_q[PF_FUNC];
      entry_function_open[e] = func_open_q[PF_FUNC];
    end
    for (int e = PF_VECTORS; e < ENTRY_COUNT; e++) begin
      entry_in_reset[e]      = func_reset_q[(e-PF_VECTORS)/VF_VECTORS+1];
      entry_quiesce[e]       = func_quiesce_q[(e-PF_VECTORS)/VF_VECTORS+1];
      entry_function_open[e] = func_open_q[(e-PF_VECTORS)/VF_VECTORS+1];
    end
  end

  // ===========================================================================
  // Register decode
  // ===========================================================================

  logic               reg_write;
  logic               reg_read;
  logic               table_hit;
  logic               pba_hit;
  logic               fq_hit;
  logic               mod_hit;
  logic [INDEX_W-1:0] table_index;
  logic [INDEX_W-1:0] mod_index;
  logic               table_qword;

  assign reg_write = mmio_reg_req_valid && mmio_reg_req.write;
  assign reg_read  = mmio_reg_req_valid && !mmio_reg_req.write;

  always_comb begin
    table_hit   = 1'b0;
    pba_hit     = 1'b0;
    fq_hit      = 1'b0;
    mod_hit     = 1'b0;
    table_index = '0;
    mod_index   = '0;
    table_qword = mmio_reg_req.offset[3];
    if (mmio_reg_req.vf_bar) begin
      if (mmio_reg_req.offset[12:6] == VF_IRQ_MOD_BASE[12:6]) begin
        mod_hit   = vector_exists(mmio_reg_req.func, '0);
        mod_index = entry_index(mmio_reg_req.func, VECTOR_W'(mmio_reg_req.offset[5:3]));
      end
      if (mmio_reg_req.offset[12:0] >= VF_MSIX_TABLE
          && mmio_reg_req.offset[12:0] < VF_MSIX_TABLE_END) begin
        table_hit   = vector_exists(mmio_reg_req.func, '0);
        table_index = entry_index(mmio_reg_req.func, VECTOR_W'(mmio_reg_req.offset[6:4]));
      end
      pba_hit = mmio_reg_req.offset[12:3] == VF_MSIX_PBA[12:3];
    end else begin
      if (mmio_reg_req.offset >= PF_MSIX_TABLE && mmio_reg_req.offset < PF_MSIX_TABLE_END) begin
        table_hit   = 1'b1;
        table_index = INDEX_W'(mmio_reg_req.offset[8:4]);
      end
      pba_hit   = mmio_reg_req.offset[19:3] == PF_MSIX_PBA[19:3];
      fq_hit    = mmio_reg_req.offset[19:8] == PF_FAULTQ_BASE[19:8];
      mod_hit   = mmio_reg_req.offset[19:8] == PF_IRQ_MOD_BASE[19:8];
      mod_index = INDEX_W'(mmio_reg_req.offset[7:3]);
    end
  end

  // ===========================================================================
  // MSI-X table
  // ===========================================================================
  // Three single-port RAMs of one dword each: address low, address high and
  // data. A register access owns the RAMs in its cycle, and the message engine
  // reads only in cycles without one. Dwords never written since reset read 0.

  localparam int DWORD_ADDR_LO = 0;
  localparam int DWORD_ADDR_HI = 1;
  localparam int DWORD_DATA = 2;
  localparam int TABLE_DWORDS = 3;

  logic [TABLE_DWORDS-1:0][ENTRY_COUNT-1:0] written_q;
  logic [ ENTRY_COUNT-1:0]                  mask_q;
  logic [ ENTRY_COUNT-1:0]                  pending_q;

  logic [TABLE_DWORDS-1:0]                  ram_request;
  logic [TABLE_DWORDS-1:0]                  ram_write;
  logic [     ENTRY_W-1:0]                  ram_address;
  logic [TABLE_DWORDS-1:0][           31:0] ram_write_data;
  logic [TABLE_DWORDS-1:0][           31:0] ram_read_data;

  logic                                     engine_read;
  logic [     ENTRY_W-1:0]                  engine_index;
  logic                                     table_write;
  logic                                     table_read;

  logic [TABLE_DWORDS-1:0][ 2**INDEX_W-1:0] written_padded;
  logic [  2**INDEX_W-1:0]                  mask_padded;

  always_comb begin
    for (int d = 0; d < TABLE_DWORDS; d++) begin
      written_padded[d] = (2 ** INDEX_W)'(written_q[d]);
    end
  end

  assign mask_padded = (2 ** INDEX_W)'(mask_q);
  assign table_write = reg_write && table_hit;
  assign table_read  = reg_read && table_hit;

  // Entry of a table access, decoded from the function and offset as
  // entry_index numbers them, so the flag writes need no add or index mux
  logic [ENTRY_COUNT-1:0] table_entry;

  always_comb begin
    for (int e = 0; e < PF_VECTORS; e++) begin
      table_entry[e] = mmio_reg_req.vf_bar ?
                       (mmio_reg_req.func == '0) && (32'(mmio_reg_req.offset[6:4]) == e) :
                       (32'(mmio_reg_req.offset[8:4]) == e);
    end
    for (int e = PF_VECTORS; e < ENTRY_COUNT; e++) begin
      table_entry[e] = mmio_reg_req.vf_bar
                    && (32'(mmio_reg_req.func) == (e - PF_VECTORS) / VF_VECTORS + 1)
                    && (32'(mmio_reg_req.offset[6:4]) == (e - PF_VECTORS) % VF_VECTORS);
    end
  end

  always_comb begin
    ram_request    = '0;
    ram_write      = '0;
    ram_address    = engine_index;
    ram_write_data = '0;
    if (table_write) begin
      ram_address = ENTRY_W'(table_index);
      if (!table_qword) begin
        ram_request[DWORD_ADDR_LO] = |mmio_reg_req.byte_enable[3:0];
        ram_request[DWORD_ADDR_HI] = |mmio_reg_req.byte_enable[7:4];
        ram_write[DWORD_ADDR_LO]   = |mmio_reg_req.byte_enable[3:0];
        ram_write[DWORD_ADDR_HI]   = |mmio_reg_req.byte_enable[7:4];
      end else begin
        ram_request[DWORD_DATA] = |mmio_reg_req.byte_enable[3:0];
        ram_write[DWORD_DATA]   = |mmio_reg_req.byte_enable[3:0];
      end
      ram_write_data[DWORD_ADDR_LO] = mmio_reg_req.wdata[31:0];
      ram_write_data[DWORD_ADDR_HI] = mmio_reg_req.wdata[63:32];
      ram_write_data[DWORD_DATA]    = mmio_reg_req.wdata[31:0];
    end else if (table_read) begin
      ram_address = ENTRY_W'(table_index);
      ram_request = '1;
    end else if (engine_read) begin
      ram_request = '1;
    end
  end

  for (genvar d = 0; d < TABLE_DWORDS; d++) begin : g_table
    hep_ram_sp #(
      .DEPTH(ENTRY_COUNT),
      .WIDTH(32)
    ) u_table_ram (
      .clk         (clk),
      .req_i       (ram_request[d]),
      .write_i     (ram_write[d]),
      .addr_i      (ram_address),
      .write_data_i(ram_write_data[d]),
      .read_data_o (ram_read_data[d])
    );
  end

  // Entries of a function are cleared by its reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      mask_q    <= '1;
    end else begin
      for (int e = 0; e < ENTRY_COUNT; e++) begin
        if (entry_in_reset[e]) begin
          for (int d = 0; d < TABLE_DWORDS; d++) begin
            written_q[d][e] <= 1'b0;
          end
          mask_q[e] <= 1'b1;
        end else if (table_write && table_entry[e]) begin
          for (int d = 0; d < TABLE_DWORDS; d++) begin
            if (ram_write[d]) begin
              written_q[d][e] <= 1'b1;
            end
          end
          if (table_qword && mmio_reg_req.byte_enable[4]) begin
            mask_q[e] <= mmio_reg_req.wdata[32];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================
  // One event per cycle enters moderation. A written fault record waits in a
  // flag, and the queue manager and the mailbox take turns. Each source enters
  // through a two-entry FIFO, so that its ready output comes from the FIFO's
  // ready flop and not from the register decode or the other source's valid.

  logic       qmgr_event_valid;
  irq_event_t qmgr_event;
  logic       qmgr_event_ready;
  logic       mmio_event_valid;
  irq_event_t mmio_event;
  logic       mmio_event_ready;

  hep_fifo #(
    .WIDTH($bits(irq_event_t)),
    .DEPTH(2)
  ) u_qmgr_event_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(qmgr_irq_event_valid),
    .push_ready_o(irq_qmgr_event_ready),
    .push_data_i (qmgr_irq_event),
    .pop_valid_o (qmgr_event_valid),
    .pop_ready_i (qmgr_event_ready),
    .pop_data_o  (qmgr_event),
    .count_o     ()
  );

  hep_fifo #(
    .WIDTH($bits(irq_event_t)),
    .DEPTH(2)
  ) u_mmio_event_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(mmio_irq_event_valid),
    .push_ready_o(irq_mmio_event_ready),
    .push_data_i (mmio_irq_event),
    .pop_valid_o (mmio_event_valid),
    .pop_ready_i (mmio_event_ready),
    .pop_data_o  (mmio_event),
    .count_o     ()
  );

  logic                    event_fault_written;
  logic                    fault_event_q;
  logic                    prefer_mmio_q;
  logic                    take_fault;
  logic                    take_qmgr;
  logic                    take_mmio;
  logic                    moderation_valid;
  logic                    moderation_ready;
  logic [     INDEX_W-1:0] moderation_index;
  logic [IRQ_FRAMES_W-1:0] moderation_frames;
  logic                    qmgr_event_exists;
  logic                    mmio_event_exists;

  assign qmgr_event_exists = vector_exists(qmgr_event.func, qmgr_event.vector);
  assign mmio_event_exists = vector_exists(mmio_event.func, mmio_event.vector);

  always_comb begin
    take_fault = 1'b0;
    take_qmgr  = 1'b0;
    take_mmio  = 1'b0;
    if (fault_event_q) begin
      take_fault = 1'b1;
    end else if (mmio_event_valid && (prefer_mmio_q || !qmgr_event_valid)) begin
      take_mmio = 1'b1;
    end else if (qmgr_event_valid) begin
      take_qmgr = 1'b1;
    end
  end

  // An event on a vector that does not exist is taken and dropped
  always_comb begin
    moderation_valid  = 1'b0;
    moderation_index  = '0;
    moderation_frames = IRQ_FRAMES_W'(1);
    if (take_fault) begin
      moderation_valid = 1'b1;
      moderation_index = INDEX_W'(VECTOR_FAULT);
    end else if (take_mmio) begin
      moderation_valid  = mmio_event_exists;
      moderation_index  = entry_index(mmio_event.func, mmio_event.vector);
      moderation_frames = mmio_event.frames;
    end else if (take_qmgr) begin
      moderation_valid  = qmgr_event_exists;
      moderation_index  = entry_index(qmgr_event.func, qmgr_event.vector);
      moderation_frames = qmgr_event.frames;
    end
  end

  assign qmgr_event_ready = take_qmgr && moderation_ready;
  assign mmio_event_ready = take_mmio && moderation_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_event_q <= 1'b0;
      prefer_mmio_q <= 1'b0;
    end else begin
      if (event_fault_written) begin
        fault_event_q <= 1'b1;
      end else if (take_fault && moderation_ready) begin
        fault_event_q <= 1'b0;
      end
      if (moderation_ready && (take_qmgr || take_mmio)) begin
        prefer_mmio_q <= take_qmgr;
      end
    end
  end

  // ===========================================================================
  // Moderation and pending bits
  // ===========================================================================

  logic                           engine_pick;
  logic                           engine_withdraw;
  logic         [    INDEX_W-1:0] pick_index;
  logic         [    INDEX_W-1:0] engine_index_q;
  logic         [ENTRY_COUNT-1:0] event_set;
  logic         [ENTRY_COUNT-1:0] entry_masked;
  logic                           mod_request;
  mod_setting_t                   mod_write_data;
  mod_setting_t                   mod_read_data;

  assign entry_masked = mask_q | ~entry_function_open;
  assign mod_request  = mmio_reg_req_valid && mod_hit
                     && (!mmio_reg_req.write || |mmio_reg_req.byte_enable[3:0]);
  assign mod_write_data.interval = mmio_reg_req.wdata[MOD_INTERVAL_W-1:0];
  assign mod_write_data.threshold = mmio_reg_req.wdata[MOD_THRESHOLD_LSB+:MOD_THRESHOLD_W];

  hep_irq_moderation #(
    .ENTRY_COUNT(ENTRY_COUNT)
  ) u_moderation (
    .clk               (clk),
    .rst_n             (rst_n),
    .entry_in_reset    (entry_in_reset),
    .entry_masked      (entry_masked),
    .setting_request   (mod_request),
    .setting_write     (mmio_reg_req.write),
    .setting_index     (mod_index),
    .setting_write_data(mod_write_data),
    .setting_read_data (mod_read_data),
    .event_valid       (moderation_valid),
    .event_index       (moderation_index),
    .event_frames      (moderation_frames),
    .event_ready       (moderation_ready),
    .window_close      (event_set)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int e = 0; e < ENTRY_COUNT; e++) begin
        if (entry_in_reset[e]) begin
          pending_q[e] <= 1'b0;
        end else if (event_set[e] || (engine_withdraw && engine_index_q == INDEX_W'(e))) begin
          pending_q[e] <= 1'b1;
        end else if (engine_pick && pick_index == INDEX_W'(e)) begin
          pending_q[e] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Message selection
  // ===========================================================================
  // Two-stage find-first over the deliverable vectors. After each pick the
  // encoder output is stale for ENCODE_STAGES cycles and is not used.

  logic [  ENTRY_COUNT-1:0]                 deliverable;
  logic [       GROUPS-1:0]                 group_any_s1;
  logic [       GROUPS-1:0][IN_GROUP_W-1:0] group_first_s1;
  logic                                     found_s2;
  logic [      INDEX_W-1:0]                 found_index_s2;
  logic [ENCODE_STAGES-1:0]                 fresh_q;

  logic [   2**INDEX_W-1:0]                 deliverable_padded;
  logic [   2**INDEX_W-1:0]                 pending_padded;

  assign deliverable = pending_q & ~mask_q & entry_function_open & ~entry_quiesce & ~entry_in_reset;
  assign deliverable_padded = (2 ** INDEX_W)'(deliverable);
  assign pending_padded = (2 ** INDEX_W)'(pending_q);

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any_s1[g]   <= 1'b0;
      group_first_s1[g] <= '0;
      for (int i = GROUP_SIZE - 1; i >= 0; i--) begin
        if (g * GROUP_SIZE + i < ENTRY_COUNT && deliverable[g*GROUP_SIZE+i]) begin
          group_any_s1[g]   <= 1'b1;
          group_first_s1[g] <= IN_GROUP_W'(i);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_s2 <= 1'b0;
    end else begin
      found_s2 <= |group_any_s1;
    end
  end

  always_ff @(posedge clk) begin
    found_index_s2 <= '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any_s1[g]) begin
        found_index_s2 <= INDEX_W'({GROUP_W'(g), group_first_s1[g]});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (engine_pick) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= {fresh_q[ENCODE_STAGES-2:0], 1'b1};
    end
  end

  // ===========================================================================
  // Message engine
  // ===========================================================================

  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_READ,
    ENGINE_DATA,
    ENGINE_SEND
  } engine_state_e;

  engine_state_e                  engine_state_q;
  logic          [    FUNC_W-1:0] engine_func_q;
  logic          [ 2**FUNC_W-1:0] func_master_padded;
  logic                           engine_master;
  logic          [          63:2] message_addr_q;
  logic          [          31:0] message_data_q;
  logic                           message_request;
  logic                           message_granted;
  logic                           message_sent;

  assign engine_pick  = engine_state_q == ENGINE_IDLE && found_s2 && fresh_q[ENCODE_STAGES-1]
                      && deliverable_padded[found_index_s2];
  assign pick_index = found_index_s2;
  assign engine_index = ENTRY_W'(engine_index_q);
  assign engine_read = engine_state_q == ENGINE_READ && !table_write && !table_read;
  assign message_request = engine_state_q == ENGINE_SEND;

  // Indexed by the registered function, so the select is one mux tree
  assign func_master_padded = (2 ** FUNC_W)'(func_master_q);
  assign engine_master      = func_master_padded[engine_func_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state_q <= ENGINE_IDLE;
    end else if (engine_withdraw) begin
      engine_state_q <= ENGINE_IDLE;
    end else begin
      case (engine_state_q)
        ENGINE_IDLE: if (engine_pick) engine_state_q <= ENGINE_READ;
        ENGINE_READ: if (engine_read) engine_state_q <= ENGINE_DATA;
        ENGINE_DATA: engine_state_q <= ENGINE_SEND;
        ENGINE_SEND: if (message_sent) engine_state_q <= ENGINE_IDLE;
        default:     engine_state_q <= ENGINE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (engine_pick) begin
      engine_index_q <= pick_index;
      engine_func_q  <= entry_func(pick_index);
    end
    if (engine_state_q == ENGINE_DATA) begin
      message_addr_q[31:2]  <= written_padded[DWORD_ADDR_LO][engine_index_q]
                               ? ram_read_data[DWORD_ADDR_LO][31:2] : '0;
      message_addr_q[63:32] <= written_padded[DWORD_ADDR_HI][engine_index_q]
                               ? ram_read_data[DWORD_ADDR_HI] : '0;
      message_data_q <= written_padded[DWORD_DATA][engine_index_q] ? ram_read_data[DWORD_DATA] : '0;
    end
  end

  // ===========================================================================
  // Fault queue
  // ===========================================================================

  fault_rec_t              fq_record_q;
  logic       [ADDR_W-1:0] fq_address_q;
  logic                    fq_writing_q;
  logic                    fault_request;
  logic                    fault_withdraw;
  logic                    fault_granted;
  logic                    fault_sent;
  logic       [      63:0] fq_read_data;

  assign event_fault_written = fault_sent;

  hep_irq_fault u_fault (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pf_reset             (func_reset_q[PF_FUNC]),
    .pf_quiesce           (func_quiesce_q[PF_FUNC]),
    .pf_master            (func_master_q[PF_FUNC]),
    .xlate_irq_fault_valid(xlate_irq_fault_valid),
    .xlate_irq_fault      (xlate_irq_fault),
    .irq_xlate_fault_ready(irq_xlate_fault_ready),
    .fq_reg_write         (reg_write && fq_hit),
    .mmio_reg_req         (mmio_reg_req),
    .read_offset          (mmio_reg_req.offset[7:0]),
    .read_data            (fq_read_data),
    .fault_request        (fault_request),
    .fault_withdraw       (fault_withdraw),
    .fault_sent           (fault_sent),
    .fq_writing_q         (fq_writing_q),
    .fq_address_q         (fq_address_q),
    .fq_record_q          (fq_record_q)
  );

  // ===========================================================================
  // Egress
  // ===========================================================================
  // The fault writer and the message engine share the port one TLP at a time.
  // Each TLP has a single payload beat, sent after its request is accepted.
  // Neither is given the port while its function's registered Bus Master
  // Enable is clear, so no request of the function is presented from the
  // second cycle after the input falls. A request already presented stays.

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_MESSAGE,
    OWNER_FAULT
  } owner_e;

  owner_e owner_q;
  logic   data_pending_q;
  logic   prefer_fault_q;
  owner_e owner_next;
  logic   message_offer;
  logic   fault_offer;

  assign message_offer = message_request && engine_master;
  assign fault_offer   = fault_request && func_master_q[PF_FUNC];

  always_comb begin
    owner_next = OWNER_NONE;
    if (fault_offer && (prefer_fault_q || !message_offer)) begin
      owner_next = OWNER_FAULT;
    end else if (message_offer) begin
      owner_next = OWNER_MESSAGE;
    end
  end

  // A picked message that has not reached egress when its function loses Bus
  // Master Enable goes back to its PBA bit. A fault record in the same state
  // is dropped and counted as the queue's other drops are.
  assign engine_withdraw = engine_state_q != ENGINE_IDLE && owner_q != OWNER_MESSAGE
                        && !engine_master;
  assign fault_withdraw  = fault_request && owner_q != OWNER_FAULT && !func_master_q[PF_FUNC];

  assign irq_tlptx_req_valid = owner_q != OWNER_NONE && !data_pending_q;
  assign irq_tlptx_data_valid = data_pending_q;
  assign message_granted = owner_q == OWNER_MESSAGE && irq_tlptx_req_valid && tlptx_irq_req_ready;
  assign fault_granted = owner_q == OWNER_FAULT && irq_tlptx_req_valid && tlptx_irq_req_ready;
  assign message_sent = owner_q == OWNER_MESSAGE && data_pending_q && tlptx_irq_data_ready;
  assign fault_sent = owner_q == OWNER_FAULT && data_pending_q && tlptx_irq_data_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q        <= OWNER_NONE;
      data_pending_q <= 1'b0;
      prefer_fault_q <= 1'b0;
    end else begin
      if (owner_q == OWNER_NONE) begin
        owner_q <= owner_next;
      end
      if (message_granted || fault_granted) begin
        data_pending_q <= 1'b1;
      end
      if (message_sent || fault_sent) begin
        data_pending_q <= 1'b0;
        owner_q        <= OWNER_NONE;
        prefer_fault_q <= message_sent;
      end
    end
  end

  always_comb begin
    irq_tlptx_req       = '0;
    irq_tlptx_req.kind  = EG_MEM_WR;
    irq_tlptx_data      = '0;
    irq_tlptx_data.last = 1'b1;
    if (owner_q == OWNER_FAULT) begin
      irq_tlptx_req.func         = FUNC_W'(PF_FUNC);
      irq_tlptx_req.addr         = fq_address_q;
      irq_tlptx_req.byte_count   = BYTE_COUNT_W'(FQ_RECORD_BYTES);
      irq_tlptx_data.data[63:0]  = fq_record_q.iova;
      irq_tlptx_data.data[70:64] = fq_record_q.func;
      irq_tlptx_data.data[74:72] = fq_record_q.reason;
      irq_tlptx_data.data[80]    = fq_record_q.access;
      irq_tlptx_data.data[95:88] = 8'h01;
    end else begin
      irq_tlptx_req.func        = engine_func_q;
      irq_tlptx_req.addr        = {message_addr_q, 2'b00};
      irq_tlptx_req.byte_count  = BYTE_COUNT_W'(4);
      irq_tlptx_data.data[31:0] = message_data_q;
    end
  end

  // ===========================================================================
  // Register read
  // ===========================================================================

  logic               read_table_q;
  logic               read_mod_q;
  logic               read_qword_q;
  logic [INDEX_W-1:0] read_index_q;
  logic [       63:0] read_direct_q;
  logic [       63:0] read_direct;
  logic               read_pending_q;

  always_comb begin
    read_direct = '0;
    if (pba_hit) begin
      if (mmio_reg_req.vf_bar) begin
        for (int v = 0; v < VF_VECTORS; v++) begin
          if (vector_exists(mmio_reg_req.func, '0)) begin
            read_direct[v] = pending_padded[entry_index(mmio_reg_req.func, VECTOR_W'(v))];
          end
        end
      end else begin
        read_direct[PF_VECTORS-1:0] = pending_q[PF_VECTORS-1:0];
      end
    end
    if (fq_hit) begin
      read_direct = fq_read_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q     <= 1'b0;
      reg_mmio_rsp_valid <= 1'b0;
    end else begin
      read_pending_q     <= reg_read;
      reg_mmio_rsp_valid <= read_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_read) begin
      read_table_q  <= table_hit;
      read_mod_q    <= mod_hit;
      read_qword_q  <= table_qword;
      read_index_q  <= table_index;
      read_direct_q <= read_direct;
    end
    if (read_pending_q) begin
      if (read_table_q && !read_qword_q) begin
        reg_mmio_rsp.rdata[31:0]  <= written_padded[DWORD_ADDR_LO][read_index_q]
                                     ? ram_read_data[DWORD_ADDR_LO] : '0;
        reg_mmio_rsp.rdata[63:32] <= written_padded[DWORD_ADDR_HI][read_index_q]
                                     ? ram_read_data[DWORD_ADDR_HI] : '0;
      end else if (read_table_q) begin
        reg_mmio_rsp.rdata[31:0]  <= written_padded[DWORD_DATA][read_index_q]
                                     ? ram_read_data[DWORD_DATA] : '0;
        reg_mmio_rsp.rdata[63:32] <= {31'b0, mask_padded[read_index_q]};
      end else if (read_mod_q) begin
        reg_mmio_rsp.rdata <= 64'({
          mod_read_data.threshold,
          {MOD_THRESHOLD_LSB - MOD_INTERVAL_W{1'b0}},
          mod_read_data.interval
        });
      end else begin
        reg_mmio_rsp.rdata <= read_direct_q;
      end
    end
  end

  // ===========================================================================
  // Quiesce and reset
  // ===========================================================================
  // A function is quiet once no message of it is being sent. The PF also
  // waits for the fault writer, and for a record taken in the first cycle of
  // its quiesce, before the writer's ready has dropped. Reset clears flops
  // only, so it acks at once.

  logic fault_taken;

  assign fault_taken = xlate_irq_fault_valid && irq_xlate_fault_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_cfg_quiesce_ack <= '0;
      irq_cfg_reset_ack   <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        irq_cfg_quiesce_ack[f] <= func_quiesce_q[f]
            && !(engine_state_q != ENGINE_IDLE && engine_func_q == FUNC_W'(f))
            && !(f == PF_FUNC && (fq_writing_q || fault_taken));
        irq_cfg_reset_ack[f] <= func_reset_q[f];
      end
    end
  end

endmodule
