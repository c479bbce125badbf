// Bitmap free list that keeps the next free index picked one cycle ahead.
module tls_credit_alloc #(
    parameter  int unsigned COUNT = 64,
    localparam int unsigned IDX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             take_i,   // the picked index is used this cycle
    input  logic [COUNT-1:0] free_i,   // any number of returns per cycle
    output logic             avail_o,
    output logic [IDX_W-1:0] index_o
);

  localparam int unsigned LEVELS = IDX_W;
  localparam int unsigned LEAVES = 1 << LEVELS;

  logic [COUNT-1:0] free_q;
  logic next_valid_q;
  logic [IDX_W-1:0] next_index_q;

  // PRIORITY ENCODER TREE
  // Lowest free index, built as a balanced tree to keep the depth at log2(COUNT).
  logic [LEVELS:0][LEAVES-1:0] node_valid;
  logic [LEVELS:0][LEAVES-1:0][IDX_W-1:0] node_index;
  logic pick_valid;
  logic [IDX_W-1:0] pick_index;

  always_comb begin
    for (int unsigned level = 0; level <= LEVELS; level++) begin
      for (int unsigned i = 0; i < LEAVES; i++) begin
        node_valid[level][i] = 1'b0;
        node_index[level][i] = '0;
      end
    end
    for (int unsigned i = 0; i < COUNT; i++) begin
      node_valid[0][i] = free_q[i];
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned i = 0; i < (LEAVES >> (level + 1)); i++) begin
        node_valid[level+1][i] = node_valid[level][2*i] || node_valid[level][2*i+1];
        if (node_valid[level][2*i]) begin
          node_index[level+1][i] = node_index[level][2*i];
        end else begin
          node_index[level+1][i] = node_index[level][2*i+1] | IDX_W'(1 << level);
        end
      end
    end
    pick_valid = node_valid[LEVELS][0];
    pick_index = node_index[LEVELS][0];
  end

  // FREE MAP AND PICKED INDEX
  logic refill;
  logic [COUNT-1:0] pick_clear;

  assign refill = !next_valid_q || take_i;

  always_comb begin
    pick_clear = '0;
    if (refill && pick_valid) begin
      pick_clear[pick_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      next_valid_q <= 1'b0;
      next_index_q <= '0;
    end else begin
      free_q <= (free_q & ~pick_clear) | free_i;
      if (refill) begin
        next_valid_q <= pick_valid;
        next_index_q <= pick_index;
      end
    end
  end

  assign avail_o = next_valid_q;
  assign index_o = next_index_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_when_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> next_valid_q)
  else $error("tls_credit_alloc: take without a free index");

  a_no_double_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_i & free_q) == '0)
  else $error("tls_credit_alloc: index returned twice");

  a_picked_not_returned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_q |-> !free_i[next_index_q])
  else $error("tls_credit_alloc: picked index returned before use");

  a_picked_not_in_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_q |-> !free_q[next_index_q]);
`endif

endmodule
