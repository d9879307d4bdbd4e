// =============================================================================
// hep_flow_table_regs.sv : flow command window, staging and result FIFOs
// =============================================================================

module hep_flow_table_regs
  import hep_pkg::*;
  import hep_flow_table_pkg::*;
(
  input  logic                                                            clk,
  input  logic                                                            rst_n,
  input  logic                                                            pf_reset,
  input  reg_req_t                                                        reg_req,
  input  logic                                                            reg_req_valid,
  output logic                                                            reg_mmio_rsp_valid,
  output reg_rsp_t                                                        reg_mmio_rsp,
  input  logic             [                NUM_FUNC-1:0][FLOW_GEN_W-1:0] func_gen,
  input  logic             [                NUM_FUNC-1:0]                 func_clear,
  output logic                                                            regs_engine_cmd_valid,
  output flow_cmd_t                                                       regs_engine_cmd,
  output logic             [$clog2(FLOW_CMD_DEPTH+1)-1:0]                 regs_engine_cmd_count,
  input  logic                                                            engine_regs_cmd_pop,
  input  logic                                                            engine_regs_result_valid,
  input  flow_result_rec_t                                                engine_regs_result
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int STAGING_REGS = 6;
  localparam int STAGING_INDEX_W = $clog2(STAGING_REGS);
  localparam int ROW_W = STAGING_REGS * 64;
  localparam int COUNT_W = $clog2(FLOW_CMD_DEPTH + 1);
  localparam int SLOT_W = $clog2(FLOW_RESULT_DEPTH);
  localparam int RESULT_COUNT_W = $clog2(FLOW_RESULT_DEPTH + 1);
  localparam int RESULT_W = $bits(flow_result_e) + 16;
  localparam int CMD_W = $bits(flow_cmd_t);

  localparam logic [3:0] REG_KEY = 4'd0;
  localparam logic [3:0] REG_SRC_HI = 4'd1;
  localparam logic [3:0] REG_SRC_LO = 4'd2;
  localparam logic [3:0] REG_DST_HI = 4'd3;
  localparam logic [3:0] REG_DST_LO = 4'd4;
  localparam logic [3:0] REG_ACTION = 4'd5;
  localparam logic [3:0] REG_GO = 4'd6;
  localparam logic [3:0] REG_STATUS = 4'd7;
  localparam logic [3:0] REG_RESULT = 4'd8;

  localparam logic [63:0] KEY_FIELDS = 64'hFFFF_FFFF_00FF_017F;
  localparam logic [63:0] ACTION_FIELDS = 64'h0000_0000_0000_0703;

  typedef logic [STAGING_REGS-1:0][63:0] staging_row_t;

  function automatic logic [63:0] byte_mask(logic [7:0] byte_enable);
    logic [63:0] mask;
    for (int b = 0; b < 8; b++) begin
      mask[b*8+:8] = {8{byte_enable[b]}};
    end
    return mask;
  endfunction

  function automatic logic [63:0] field_mask(logic [3:0] index);
    case (index)
      REG_KEY:    return KEY_FIELDS;
      REG_ACTION: return ACTION_FIELDS;
      default:    return '1;
    endcase
  endfunction

  function automatic logic func_staged(logic [NUM_FUNC-1:0] staged, logic [FUNC_W-1:0] func);
    logic [2**FUNC_W-1:0] padded;
    padded = (2 ** FUNC_W)'(staged);
    return padded[func];
  endfunction

  // Generation of a function, read by index from the array padded to every
  // function number; the padding reads 0
  function automatic logic [FLOW_GEN_W-1:0] gen_of(logic [NUM_FUNC-1:0][FLOW_GEN_W-1:0] gens,
                                                   logic [FUNC_W-1:0] func);
    logic [2**FUNC_W-1:0][FLOW_GEN_W-1:0] padded;
    padded = (2 ** FUNC_W * FLOW_GEN_W)'(gens);
    return padded[func];
  endfunction

  // ===========================================================================
  // Decode, stage 0
  // ===========================================================================

  logic              in_window;
  logic [       3:0] reg_index;
  logic              staging_read;
  logic              result_pop;
  logic [FUNC_W-1:0] req_func;

  // PF window at 40000h, VF window at 0200h
  assign in_window = reg_req.vf_bar ?
                     (reg_req.offset[19:7] == 13'h0004) :
                     ((reg_req.offset[19:16] == 4'h4) && (reg_req.offset[15:7] == '0));
  assign reg_index = reg_req.offset[6:3];
  assign req_func = reg_req.func;

  assign staging_read = reg_req_valid && in_window && (int'(req_func) < NUM_FUNC) &&
                        ((reg_index < 4'(STAGING_REGS)) ||
                         ((reg_index == REG_GO) && reg_req.write));

  // ===========================================================================
  // Request, stage 1
  // ===========================================================================

  logic              valid_r1;
  logic              write_r1;
  logic              in_window_r1;
  logic [       3:0] reg_index_r1;
  logic [FUNC_W-1:0] func_r1;
  logic [      63:0] wdata_r1;
  logic [       7:0] byte_enable_r1;
  logic              pop_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
      pop_r1   <= 1'b0;
    end else begin
      valid_r1 <= reg_req_valid;
      pop_r1   <= result_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_req_valid) begin
      write_r1       <= reg_req.write;
      in_window_r1   <= in_window;
      reg_index_r1   <= reg_index;
      func_r1        <= req_func;
      wdata_r1       <= reg_req.wdata;
      byte_enable_r1 <= reg_req.byte_enable;
    end
  end

  // ===========================================================================
  // Staging RAM, one row per function
  // ===========================================================================

  // One read in stage 0 and one write in stage 1 per cycle. A write in the
  // same cycle as a read of its row is forwarded to that read in stage 1.
  staging_row_t                ram_row_r1;
  staging_row_t                row_r1;
  staging_row_t                row_write_data;
  logic                        row_write;
  logic                        forward_valid_q;
  logic         [  FUNC_W-1:0] forward_func_q;
  staging_row_t                forward_row_q;
  logic         [NUM_FUNC-1:0] staging_valid_q;
  logic         [        63:0] lane_mask;

  hep_ram_1r1w #(
    .DEPTH(NUM_FUNC),
    .WIDTH(ROW_W)
  ) u_staging (
    .clk         (clk),
    .read_i      (staging_read),
    .read_addr_i (req_func),
    .read_data_o (ram_row_r1),
    .write_i     (row_write),
    .write_addr_i(func_r1),
    .write_data_i(row_write_data)
  );

  always_comb begin
    if (forward_valid_q && (forward_func_q == func_r1)) begin
      row_r1 = forward_row_q;
    end else if (func_staged(staging_valid_q, func_r1)) begin
      row_r1 = ram_row_r1;
    end else begin
      row_r1 = '0;
    end
  end

  assign row_write = valid_r1 && write_r1 && in_window_r1 && (reg_index_r1 < 4'(STAGING_REGS));
  assign lane_mask = byte_mask(byte_enable_r1) & field_mask(reg_index_r1);

  always_comb begin
    row_write_data = row_r1;
    for (int r = 0; r < STAGING_REGS; r++) begin
      if (reg_index_r1 == 4'(r)) begin
        row_write_data[r] = (row_r1[r] & ~lane_mask) | (wdata_r1 & lane_mask);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= 1'b0;
      staging_valid_q <= '0;
    end else begin
      forward_valid_q <= row_write;
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (func_clear[f]) begin
          staging_valid_q[f] <= 1'b0;
        end else if (row_write && (func_r1 == FUNC_W'(f))) begin
          staging_valid_q[f] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_write) begin
      forward_func_q <= func_r1;
      forward_row_q  <= row_write_data;
    end
  end

  // ===========================================================================
  // Command FIFO
  // ===========================================================================

  logic                    go;
  logic                    go_ready;
  flow_cmd_t               go_cmd;
  logic      [COUNT_W-1:0] cmd_count;
  logic      [        1:0] go_op;
  logic      [       15:0] go_cookie;

  assign go_op = wdata_r1[1:0] & {2{byte_enable_r1[0]}};
  assign go_cookie = wdata_r1[31:16] & {{8{byte_enable_r1[3]}}, {8{byte_enable_r1[2]}}};

  // Operations other than insert and delete are not queued, and nothing is
  // queued during a PF reset
  assign go = valid_r1 && write_r1 && in_window_r1 && (reg_index_r1 == REG_GO) &&
              (go_op <= 2'(FLOW_OP_DELETE)) && !pf_reset;

  // The generation is looked up for each source of the key row at once, so
  // that the row select does not stand in front of the 65-way select
  logic [FLOW_GEN_W-1:0] go_stamp;

  always_comb begin
    if (func_r1 != FUNC_W'(PF_FUNC)) begin
      go_stamp = gen_of(func_gen, func_r1);
    end else if (forward_valid_q && (forward_func_q == func_r1)) begin
      go_stamp = gen_of(func_gen, forward_row_q[REG_KEY][6:0]);
    end else if (func_staged(staging_valid_q, func_r1)) begin
      go_stamp = gen_of(func_gen, ram_row_r1[REG_KEY][6:0]);
    end else begin
      go_stamp = gen_of(func_gen, '0);
    end
  end

  always_comb begin
    go_cmd.op           = flow_op_e'(go_op);
    go_cmd.issuer       = func_r1;
    go_cmd.key.func     = (func_r1 == FUNC_W'(PF_FUNC)) ? row_r1[REG_KEY][6:0] : func_r1;
    go_cmd.key.ip_v6    = row_r1[REG_KEY][8];
    go_cmd.key.protocol = row_r1[REG_KEY][23:16];
    go_cmd.key.src_port = row_r1[REG_KEY][47:32];
    go_cmd.key.dst_port = row_r1[REG_KEY][63:48];
    go_cmd.key.src_addr = {row_r1[REG_SRC_HI], row_r1[REG_SRC_LO]};
    go_cmd.key.dst_addr = {row_r1[REG_DST_HI], row_r1[REG_DST_LO]};
    go_cmd.action.kind  = action_kind_e'(row_r1[REG_ACTION][1:0]);
    go_cmd.action.queue = row_r1[REG_ACTION][10:8];
    go_cmd.cookie       = go_cookie;
    go_cmd.stamp        = go_stamp;
  end

  hep_fifo #(
    .WIDTH  (CMD_W),
    .DEPTH  (FLOW_CMD_DEPTH),
    .USE_RAM(1'b1)
  ) u_cmd_fifo (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid_i(go),
    .push_ready_o(go_ready),
    .push_data_i (go_cmd),
    .pop_valid_o (regs_engine_cmd_valid),
    .pop_ready_i (engine_regs_cmd_pop),
    .pop_data_o  (regs_engine_cmd),
    .count_o     (cmd_count)
  );

  assign regs_engine_cmd_count = cmd_count;

  // Discards of a full FIFO, counted per function and held at the maximum
  logic [NUM_FUNC-1:0][15:0] discard_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_count_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (func_clear[f]) begin
          discard_count_q[f] <= '0;
        end else if (go && !go_ready && (func_r1 == FUNC_W'(f)) && (discard_count_q[f] != '1)) begin
          discard_count_q[f] <= discard_count_q[f] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Result FIFOs, eight entries per function in one RAM
  // ===========================================================================

  logic [NUM_FUNC-1:0][        SLOT_W-1:0] result_head_q;
  logic [NUM_FUNC-1:0][        SLOT_W-1:0] result_tail_q;
  logic [NUM_FUNC-1:0][RESULT_COUNT_W-1:0] result_count_q;
  logic                                    result_push;
  logic [  FUNC_W-1:0]                     push_func;
  logic [RESULT_W-1:0]                     result_read_r1;
  logic [  SLOT_W-1:0]                     pop_slot;
  logic [  SLOT_W-1:0]                     push_slot;

  logic [NUM_FUNC-1:0]                     pushed;
  logic [NUM_FUNC-1:0]                     popped;

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      pushed[f] = engine_regs_result_valid && (push_func == FUNC_W'(f)) &&
                  (result_count_q[f] != RESULT_COUNT_W'(FLOW_RESULT_DEPTH)) && !func_clear[f];
      popped[f] = reg_req_valid && !reg_req.write && in_window &&
                  (reg_index == REG_RESULT) && (req_func == FUNC_W'(f)) &&
                  (result_count_q[f] != '0) && !func_clear[f];
    end
  end

  assign push_func   = engine_regs_result.issuer;
  assign result_push = |pushed;
  assign result_pop  = |popped;

  // Slots are read by index, padded to every function number
  logic [2**FUNC_W-1:0][SLOT_W-1:0] head_padded;
  logic [2**FUNC_W-1:0][SLOT_W-1:0] tail_padded;

  assign head_padded = (2 ** FUNC_W * SLOT_W)'(result_head_q);
  assign tail_padded = (2 ** FUNC_W * SLOT_W)'(result_tail_q);
  assign pop_slot    = head_padded[req_func];
  assign push_slot   = tail_padded[push_func];

  // A push never meets a pop of the same slot: the FIFO then is neither
  // empty nor full
  hep_ram_1r1w #(
    .DEPTH(NUM_FUNC * FLOW_RESULT_DEPTH),
    .WIDTH(RESULT_W)
  ) u_results (
    .clk         (clk),
    .read_i      (result_pop),
    .read_addr_i ({req_func, pop_slot}),
    .read_data_o (result_read_r1),
    .write_i     (result_push),
    .write_addr_i({push_func, push_slot}),
    .write_data_i({engine_regs_result.result, engine_regs_result.cookie})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_head_q  <= '0;
      result_tail_q  <= '0;
      result_count_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (func_clear[f]) begin
          result_head_q[f]  <= '0;
          result_tail_q[f]  <= '0;
          result_count_q[f] <= '0;
        end else begin
          if (pushed[f]) begin
            result_tail_q[f] <= result_tail_q[f] + 1'b1;
          end
          if (popped[f]) begin
            result_head_q[f] <= result_head_q[f] + 1'b1;
          end
          if (pushed[f] && !popped[f]) begin
            result_count_q[f] <= result_count_q[f] + 1'b1;
          end else if (popped[f] && !pushed[f]) begin
            result_count_q[f] <= result_count_q[f] - 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Read response, stage 2
  // ===========================================================================

  logic [                  63:0]       read_data_r1;
  logic [                  63:0]       status_r1;
  logic [         2**FUNC_W-1:0][15:0] discard_padded;
  logic [2**STAGING_INDEX_W-1:0][63:0] row_padded_r1;

  assign discard_padded = (2 ** FUNC_W * 16)'(discard_count_q);
  assign row_padded_r1  = (2 ** STAGING_INDEX_W * 64)'(row_r1);

  always_comb begin
    status_r1        = '0;
    status_r1[4:0]   = 5'(FLOW_CMD_DEPTH) - 5'(cmd_count);
    status_r1[47:32] = discard_padded[func_r1];
  end

  always_comb begin
    read_data_r1 = '0;
    if (in_window_r1) begin
      if (reg_index_r1 < 4'(STAGING_REGS)) begin
        read_data_r1 = row_padded_r1[reg_index_r1[STAGING_INDEX_W-1:0]];
      end else if (reg_index_r1 == REG_STATUS) begin
        read_data_r1 = status_r1;
      end else if ((reg_index_r1 == REG_RESULT) && pop_r1) begin
        read_data_r1[63]    = 1'b1;
        read_data_r1[31:16] = result_read_r1[15:0];
        read_data_r1[2:0]   = result_read_r1[RESULT_W-1-:3];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mmio_rsp_valid <= 1'b0;
    end else begin
      reg_mmio_rsp_valid <= valid_r1 && !write_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r1 && !write_r1) begin
      reg_mmio_rsp.rdata <= read_data_r1;
    end
  end

endmodule
