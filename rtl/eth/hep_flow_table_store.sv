// =============================================================================
// hep_flow_table_store.sv : way RAMs, occupancy and lookup pipeline
// =============================================================================

module hep_flow_table_store
  import hep_pkg::*;
#(
  parameter  int BUCKETS  = FLOW_BUCKETS,
  localparam int BUCKET_W = $clog2(BUCKETS)
) (
  input  logic                                       clk,
  input  logic                                       rst_n,
  input  logic                                       cls_flow_lookup_valid,
  input  flow_key_t                                  cls_flow_lookup_key,
  output logic                                       flow_cls_lookup_ready,
  output logic                                       flow_cls_rsp_valid,
  output flow_rsp_t                                  flow_cls_rsp,
  input  logic        [NUM_FUNC-1:0][FLOW_GEN_W-1:0] func_gen,
  input  logic                                       engine_busy,
  input  logic                                       engine_store_req,
  input  logic                                       engine_store_write,
  input  logic        [         1:0][  BUCKET_W-1:0] engine_store_bucket,
  input  logic        [         1:0][  BUCKET_W-1:0] engine_store_read_bucket,
  input  logic        [         7:0]                 engine_store_way_mask,
  input  flow_entry_t                                engine_store_entry,
  input  flow_key_t                                  engine_store_key,
  input  logic        [         2:0]                 engine_store_capture_way,
  output logic                                       store_engine_grant,
  output logic        [         7:0]                 store_engine_match_s5,
  output logic        [         7:0]                 store_engine_stale_s5,
  output logic        [         7:0]                 store_engine_occupied_s5,
  output logic        [         7:0][  BUCKET_W-1:0] store_engine_alt_s5,
  output flow_entry_t                                store_engine_entry_s5,
  input  logic                                       engine_store_clear,
  input  logic                                       engine_store_query,
  input  logic        [         7:0][  BUCKET_W-1:0] engine_store_query_bucket,
  output logic        [         7:0][ FLOW_WAYS-1:0] store_engine_query_occupied
);

  // Way index i = side * FLOW_WAYS + way, sides 0 and 1 are the two sub-tables
  localparam int SIDES = 2;
  localparam int WAYS_TOTAL = SIDES * FLOW_WAYS;
  localparam int ENTRY_W = $bits(flow_entry_t);

  // Generation of a function, read by index from the array padded to every
  // function number; the padding reads 0
  function automatic logic [FLOW_GEN_W-1:0] gen_of(logic [NUM_FUNC-1:0][FLOW_GEN_W-1:0] gens,
                                                   logic [FUNC_W-1:0] func);
    logic [2**FUNC_W-1:0][FLOW_GEN_W-1:0] padded;
    padded = (2 ** FUNC_W * FLOW_GEN_W)'(gens);
    return padded[func];
  endfunction

  // ===========================================================================
  // Slot rule
  // ===========================================================================

  // Every fourth RAM slot is kept free of lookups while the engine has work.
  // Lookups take three cycles to reach the RAMs, so the slot is reserved at
  // acceptance and falls in the RAM cycle three cycles later.
  logic [1:0] slot_q;
  logic       lookup_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 2'd1;
    end
  end

  assign flow_cls_lookup_ready = !((slot_q == 2'd3) && engine_busy);
  assign lookup_accept         = cls_flow_lookup_valid && flow_cls_lookup_ready;

  // ===========================================================================
  // Lookup key and hash, stages 1 to 3
  // ===========================================================================

  logic                     lookup_s1;
  logic                     lookup_s3;
  flow_key_t                key_s1;
  flow_key_t                key_s2;
  flow_key_t                key_s3;
  logic      [BUCKET_W-1:0] bucket0_s3;
  logic      [BUCKET_W-1:0] bucket1_s3;
  logic                     lookup_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s1 <= 1'b0;
      lookup_s2 <= 1'b0;
    end else begin
      lookup_s1 <= lookup_accept;
      lookup_s2 <= lookup_s1;
    end
  end

  // The key is taken in every cycle and used only under lookup_s1, so that
  // the lookup valid from the port is no load enable of the key flops
  always_ff @(posedge clk) begin
    key_s1 <= cls_flow_lookup_key;
    if (lookup_s1) begin
      key_s2 <= key_s1;
    end
    if (lookup_s2) begin
      key_s3 <= key_s2;
    end
  end

  hep_flow_table_hash #(
    .BUCKET_W(BUCKET_W)
  ) u_hash (
    .clk            (clk),
    .rst_n          (rst_n),
    .key_valid_s0   (lookup_s1),
    .key_s0         (key_s1),
    .bucket_valid_s2(lookup_s3),
    .bucket0_s2     (bucket0_s3),
    .bucket1_s2     (bucket1_s3)
  );

  // ===========================================================================
  // RAM slot, stage 3
  // ===========================================================================

  logic        [     SIDES-1:0][BUCKET_W-1:0] ram_addr;
  logic        [WAYS_TOTAL-1:0]               ram_req;
  logic                                       ram_write;
  flow_entry_t [WAYS_TOTAL-1:0]               ram_read_data;
  logic        [FLOW_GEN_W-1:0]               gen_ref_s3;
  logic                                       read_s3;

  assign store_engine_grant = engine_store_req && !lookup_s3;
  assign ram_write = store_engine_grant && engine_store_write;
  assign read_s3 = lookup_s3 || (store_engine_grant && !engine_store_write);
  assign ram_addr[0] = lookup_s3 ? bucket0_s3 : engine_store_bucket[0];
  assign ram_addr[1] = lookup_s3 ? bucket1_s3 : engine_store_bucket[1];
  assign gen_ref_s3 = lookup_s3 ? gen_of(
    func_gen, key_s3.func
  ) : gen_of(
    func_gen, engine_store_key.func
  );

  for (genvar i = 0; i < WAYS_TOTAL; i++) begin : g_way
    assign ram_req[i] = read_s3 || (ram_write && engine_store_way_mask[i]);

    hep_ram_sp #(
      .DEPTH(BUCKETS),
      .WIDTH(ENTRY_W)
    ) u_ram (
      .clk         (clk),
      .req_i       (ram_req[i]),
      .write_i     (ram_write),
      .addr_i      (ram_addr[i/FLOW_WAYS]),
      .write_data_i(engine_store_entry),
      .read_data_o (ram_read_data[i])
    );
  end

  // ===========================================================================
  // Occupancy flops
  // ===========================================================================

  // The flops take a write or a clear one cycle after the RAMs do, so that
  // the engine's state decode does not reach all 16,384 enables in one cycle
  logic                                update_write_q;
  logic                                update_clear_q;
  logic [     SIDES-1:0][BUCKET_W-1:0] update_bucket_q;
  logic [WAYS_TOTAL-1:0]               update_mask_q;
  logic                                update_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_write_q <= 1'b0;
      update_clear_q <= 1'b0;
    end else begin
      update_write_q <= ram_write;
      update_clear_q <= engine_store_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write) begin
      update_bucket_q <= engine_store_bucket;
      update_mask_q   <= engine_store_way_mask;
      update_valid_q  <= engine_store_entry.valid;
    end
  end

  logic [FLOW_WAYS-1:0] occupied_q[SIDES][BUCKETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SIDES; s++) begin
        for (int b = 0; b < BUCKETS; b++) begin
          occupied_q[s][b] <= '0;
        end
      end
    end else if (update_clear_q) begin
      for (int s = 0; s < SIDES; s++) begin
        for (int b = 0; b < BUCKETS; b++) begin
          occupied_q[s][b] <= '0;
        end
      end
    end else if (update_write_q) begin
      for (int s = 0; s < SIDES; s++) begin
        for (int w = 0; w < FLOW_WAYS; w++) begin
          if (update_mask_q[s*FLOW_WAYS+w]) begin
            occupied_q[s][update_bucket_q[s]][w] <= update_valid_q;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Compare, stage 4
  // ===========================================================================

  // The occupancy flops are read in stage 4 from a registered bucket. Because
  // the update also lands a cycle late, the read sees exactly the writes made
  // before the RAM access of stage 3, with no bypass. The bucket is taken from
  // its sources rather than from the loaded RAM address net.
  logic                                     read_s4;
  logic                                     lookup_s4;
  flow_key_t                                key_s4;
  logic      [FLOW_GEN_W-1:0]               gen_ref_s4;
  logic      [     SIDES-1:0][BUCKET_W-1:0] bucket_s4;
  logic      [WAYS_TOTAL-1:0]               occupied_s4;
  logic      [           2:0]               capture_way_s4;
  logic      [WAYS_TOTAL-1:0]               key_match_s4;
  logic      [WAYS_TOTAL-1:0]               old_gen_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s4   <= 1'b0;
      lookup_s4 <= 1'b0;
    end else begin
      read_s4   <= read_s3;
      lookup_s4 <= lookup_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s3) begin
      key_s4         <= lookup_s3 ? key_s3 : engine_store_key;
      gen_ref_s4     <= gen_ref_s3;
      bucket_s4      <= lookup_s3 ? {bucket1_s3, bucket0_s3} : engine_store_read_bucket;
      capture_way_s4 <= engine_store_capture_way;
    end
  end

  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      occupied_s4[s*FLOW_WAYS+:FLOW_WAYS] = occupied_q[s][bucket_s4[s]];
    end
  end

  // Occupancy is applied in stage 5, away from the occupancy read
  always_comb begin
    for (int i = 0; i < WAYS_TOTAL; i++) begin
      key_match_s4[i] = ram_read_data[i].valid && (ram_read_data[i].gen == gen_ref_s4) &&
                        (ram_read_data[i].key == key_s4);
      old_gen_s4[i] = !ram_read_data[i].valid ||
        (ram_read_data[i].gen != gen_of(func_gen, ram_read_data[i].key.func));
    end
  end

  // ===========================================================================
  // Results, stage 5
  // ===========================================================================

  logic                     lookup_s5;
  logic    [WAYS_TOTAL-1:0] key_match_s5;
  logic    [WAYS_TOTAL-1:0] occupied_s5;
  logic    [WAYS_TOTAL-1:0] match_s5;
  action_t [WAYS_TOTAL-1:0] action_s5;
  logic    [WAYS_TOTAL-1:0] engine_key_match_s5;
  logic    [WAYS_TOTAL-1:0] engine_old_gen_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s5 <= 1'b0;
    end else begin
      lookup_s5 <= lookup_s4;
    end
  end

  // The engine's copy is loaded by engine reads only, so that it holds
  // through the engine's query and evaluation while lookups go on
  always_ff @(posedge clk) begin
    if (read_s4) begin
      key_match_s5 <= key_match_s4;
      occupied_s5  <= occupied_s4;
      for (int i = 0; i < WAYS_TOTAL; i++) begin
        action_s5[i] <= ram_read_data[i].action;
      end
    end
    if (read_s4 && !lookup_s4) begin
      engine_key_match_s5      <= key_match_s4;
      engine_old_gen_s5        <= old_gen_s4;
      store_engine_occupied_s5 <= occupied_s4;
      store_engine_entry_s5    <= ram_read_data[capture_way_s4];
      for (int i = 0; i < WAYS_TOTAL; i++) begin
        store_engine_alt_s5[i] <= BUCKET_W'(ram_read_data[i].alt_bucket);
      end
    end
  end

  assign match_s5              = key_match_s5 & occupied_s5;
  assign store_engine_match_s5 = engine_key_match_s5 & store_engine_occupied_s5;
  assign store_engine_stale_s5 = engine_old_gen_s5 & store_engine_occupied_s5;

  // ===========================================================================
  // Engine query
  // ===========================================================================

  // The engine tests eight buckets for a free way in its query cycle and
  // reads the answer in the next. No write is pending then, because the
  // engine writes nothing between its read and its evaluation.
  always_ff @(posedge clk) begin
    if (engine_store_query) begin
      for (int p = 0; p < WAYS_TOTAL; p++) begin
        store_engine_query_occupied[p] <= occupied_q[p/FLOW_WAYS][engine_store_query_bucket[p]];
      end
    end
  end

  // ===========================================================================
  // Lookup response, stage 6
  // ===========================================================================

  flow_rsp_t rsp_s5;

  // A key sits in two ways only while it is being moved, with one action
  always_comb begin
    rsp_s5 = '0;
    for (int i = WAYS_TOTAL - 1; i >= 0; i--) begin
      if (match_s5[i]) begin
        rsp_s5.hit    = 1'b1;
        rsp_s5.action = action_s5[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_cls_rsp_valid <= 1'b0;
    end else begin
      flow_cls_rsp_valid <= lookup_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_s5) begin
      flow_cls_rsp <= rsp_s5;
    end
  end

endmodule
