// =============================================================================
// hep_dma_tx_pool_props.sv : frame-buffer chunks listed or owned, once
// =============================================================================

module hep_dma_tx_pool_props #(
  parameter  int CHUNKS     = 128,
  parameter  bit ASSUME_ENV = 1'b0,
  localparam int INDEX_W    = $clog2(CHUNKS),
  localparam int COUNT_W    = $clog2(CHUNKS + 1)
) (
  input logic clk,
  input logic rst_n,

  // Pool ports
  input logic               reserve_valid,
  input logic [COUNT_W-1:0] reserve_count,
  input logic               take_valid,
  input logic [INDEX_W-1:0] take_chunk,
  input logic               give_valid,
  input logic [INDEX_W-1:0] give_chunk,

  // List state, entry 0 in the low bits
  input logic [CHUNKS*INDEX_W-1:0] entries,
  input logic [       INDEX_W-1:0] head,
  input logic [       INDEX_W-1:0] tail,
  input logic [       COUNT_W-1:0] listed,
  input logic [       COUNT_W-1:0] free
);

  // ===========================================================================
  // Chunks out of the list and chunks promised
  // ===========================================================================

  logic [ CHUNKS-1:0] out_q;
  logic [COUNT_W-1:0] promised_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q      <= '0;
      promised_q <= '0;
    end else begin
      if (give_valid) out_q[give_chunk] <= 1'b0;
      if (take_valid) out_q[take_chunk] <= 1'b1;
      promised_q <= promised_q + (reserve_valid ? reserve_count : '0) - COUNT_W'(take_valid);
    end
  end

  // ===========================================================================
  // Places of each chunk
  // ===========================================================================

  logic [CHUNKS-1:0] single;
  logic [COUNT_W:0]  out_total;
  logic              tail_ok;

  always_comb begin
    out_total = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      logic [COUNT_W:0] places;
      places = (COUNT_W + 1)'(out_q[c]);
      for (int e = 0; e < CHUNKS; e++) begin
        logic [INDEX_W:0] age;
        age = ((INDEX_W + 1)'(e) + (INDEX_W + 1)'(CHUNKS) - (INDEX_W + 1)'(head)) %
              (INDEX_W + 1)'(CHUNKS);
        if ((COUNT_W + 1)'(age) < (COUNT_W + 1)'(listed) &&
            entries[e*INDEX_W+:INDEX_W] == INDEX_W'(c)) begin
          places = places + 1'b1;
        end
      end
      single[c] = (places == (COUNT_W + 1)'(1));
      out_total = out_total + (COUNT_W + 1)'(out_q[c]);
    end
    tail_ok = (32'(tail) == (32'(head) + 32'(listed)) % CHUNKS);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic reserve_ok;
  logic take_ok;
  logic give_ok;

  assign reserve_ok = !reserve_valid || (reserve_count != '0 && reserve_count <= free);
  assign take_ok    = !take_valid ||
                      (32'(promised_q) + (reserve_valid ? 32'(reserve_count) : 0) != 0);
  assign give_ok    = !give_valid || (out_q[give_chunk] && !(take_valid && take_chunk == give_chunk));

  // The users of the pool stand outside the formal harness, so there their
  // rules are assumed
  if (ASSUME_ENV) begin : g_env_assume
    a_reserve_fits :
    assume property (@(posedge clk) !rst_n || reserve_ok);
    a_take_promised :
    assume property (@(posedge clk) !rst_n || take_ok);
    a_give_owned :
    assume property (@(posedge clk) !rst_n || give_ok);
  end else begin : g_env_assert
    p_reserve_fits :
    assert property (@(posedge clk) !rst_n || reserve_ok);
    p_take_promised :
    assert property (@(posedge clk) !rst_n || take_ok);
    p_give_owned :
    assert property (@(posedge clk) !rst_n || give_ok);
  end

  for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
    p_chunk_single :
    assert property (@(posedge clk) !rst_n || single[c]);
  end

  p_tail_follows :
  assert property (@(posedge clk) !rst_n || tail_ok);

  p_listed_exact :
  assert property (@(posedge clk) !rst_n || 32'(listed) + 32'(out_total) == CHUNKS);

  p_free_exact :
  assert property (@(posedge clk) !rst_n || 32'(free) + 32'(promised_q) == 32'(listed));

  p_take_listed :
  assert property (@(posedge clk) !rst_n || !take_valid || (listed != '0 && !out_q[take_chunk]));

endmodule
