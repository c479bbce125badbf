// Round-robin pick: the lowest request above the last pick, else the lowest request.
module tls_xbar_rr #(
    parameter  int unsigned NUM   = 2,
    localparam int unsigned IDX_W = (NUM > 1) ? $clog2(NUM) : 1
) (
    input  logic [  NUM-1:0] request_i,
    input  logic [IDX_W-1:0] last_i,     // pick of the last turn, searched after
    output logic             valid_o,
    output logic [  NUM-1:0] grant_o,    // one-hot, zero without a request
    output logic [IDX_W-1:0] pick_o
);

  // SEARCH WINDOW
  logic [NUM-1:0] above;
  logic [NUM-1:0] window;

  always_comb begin
    for (int unsigned i = 0; i < NUM; i++) begin
      above[i] = request_i[i] && (IDX_W'(i) > last_i);
    end
  end

  assign window  = (above != '0) ? above : request_i;

  // LOWEST SET BIT
  // Two's complement isolates the lowest bit, so the pick is one carry chain and no loop.
  assign grant_o = window & (~window + NUM'(1));
  assign valid_o = (request_i != '0);

  always_comb begin
    pick_o = '0;
    for (int unsigned i = 0; i < NUM; i++) begin
      if (grant_o[i]) begin
        pick_o = pick_o | IDX_W'(i);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    a_grant_requested :
    assert final (((grant_o & ~request_i) == '0) && (valid_o == (grant_o != '0)))
    else $error("tls_xbar_rr: grant %b for requests %b", grant_o, request_i);
  end
`endif

endmodule
