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
  // Lowest free index, built as a balanced tree to keep the depth at log2(COUNT). Each level
  // is its own generate block, so elaboration unrolls nothing procedurally.
  logic pick_valid;
  logic [IDX_W-1:0] pick_index;

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned WIDTH = LEAVES >> level;
    logic [WIDTH-1:0] valid;
    logic [WIDTH-1:0][IDX_W-1:0] index;

    if (level == 0) begin : g_leaves
      for (genvar i = 0; i < WIDTH; i++) begin : g_leaf
        if (i < COUNT) begin : g_used
          assign valid[i] = free_q[i];
        end else begin : g_pad
          assign valid[i] = 1'b0;
        end
        assign index[i] = '0;
      end
    end else begin : g_nodes
      for (genvar i = 0; i < WIDTH; i++) begin : g_node
        assign valid[i] = g_level[level-1].valid[2*i] || g_level[level-1].valid[2*i+1];
        assign index[i] = g_level[level-1].valid[2*i] ? g_level[level-1].index[2*i] :
            (g_level[level-1].index[2*i+1] | IDX_W'(1 << (level - 1)));
      end
    end
  end

  assign pick_valid = g_level[LEVELS].valid[0];
  assign pick_index = g_level[LEVELS].index[0];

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
