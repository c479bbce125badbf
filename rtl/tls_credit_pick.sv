// Round-robin pick of one set bit, starting above the last index picked.
module tls_credit_pick #(
    parameter  int unsigned COUNT = 64,
    localparam int unsigned IDX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [COUNT-1:0] req_i,
    input  logic             take_i,   // the pick is used this cycle
    output logic             valid_o,
    output logic [IDX_W-1:0] index_o
);

  // The requests above the last pick form the low half of a doubled vector, so the lowest set
  // bit of that vector is the round-robin winner.
  localparam int unsigned WIDE = 2 * COUNT;
  localparam int unsigned LEVELS = $clog2(WIDE);
  localparam int unsigned LEAVES = 1 << LEVELS;

  logic [IDX_W-1:0] last_q;
  logic [COUNT-1:0] above;
  logic [ WIDE-1:0] wide;

  always_comb begin
    for (int unsigned i = 0; i < COUNT; i++) begin
      above[i] = (IDX_W'(i) > last_q);
    end
  end

  assign wide = {req_i, req_i & above};

  // PRIORITY TREE
  logic [LEVELS-1:0] wide_index;

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned WIDTH = LEAVES >> level;
    logic [WIDTH-1:0] valid;
    logic [WIDTH-1:0][LEVELS-1:0] index;

    if (level == 0) begin : g_leaves
      for (genvar i = 0; i < WIDTH; i++) begin : g_leaf
        if (i < WIDE) begin : g_used
          assign valid[i] = wide[i];
        end else begin : g_pad
          assign valid[i] = 1'b0;
        end
        assign index[i] = '0;
      end
    end else begin : g_nodes
      for (genvar i = 0; i < WIDTH; i++) begin : g_node
        assign valid[i] = g_level[level-1].valid[2*i] || g_level[level-1].valid[2*i+1];
        assign index[i] = g_level[level-1].valid[2*i] ? g_level[level-1].index[2*i] :
            (g_level[level-1].index[2*i+1] | LEVELS'(1 << (level - 1)));
      end
    end
  end

  assign wide_index = g_level[LEVELS].index[0];
  assign valid_o = g_level[LEVELS].valid[0];

  // The index is folded back without a divide, because it lies below twice the count.
  always_comb begin
    if (32'(wide_index) >= COUNT) begin
      index_o = IDX_W'(32'(wide_index) - COUNT);
    end else begin
      index_o = IDX_W'(wide_index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (take_i && valid_o) begin
      last_q <= index_o;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pick_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> req_i[index_o])
  else $error("tls_credit_pick: picked index %0d not requested", index_o);

  a_pick_when_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) == valid_o);
`endif

endmodule
