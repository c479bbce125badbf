// Round-robin read scheduler of one source buffer.
module tls_xbar_sched
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic        [NUM_PORTS-1:0] req_valid_i,  // egresses streaming from this source
    input  tls_rd_req_t [NUM_PORTS-1:0] req_i,
    input  logic        [          1:0] bank_busy_i,
    output logic                        rd_valid_o,
    output tls_rd_req_t                 rd_req_o,
    output logic        [NUM_PORTS-1:0] gnt_o
);

  localparam int unsigned IDX_W = $clog2(NUM_PORTS);

  // BANK CHECK
  // Payload word k sits in bank (k-1) mod 2, and the header store never conflicts.
  logic [NUM_PORTS-1:0] cand;

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_cand
    logic header;
    logic bank;

    assign header = (req_i[e].widx == '0);
    assign bank = !req_i[e].widx[0];
    assign cand[e] = req_valid_i[e] && (header || !bank_busy_i[bank]);
  end

  // ROUND ROBIN
  logic [IDX_W-1:0] last_q;
  logic [IDX_W-1:0] pick_idx;

  tls_xbar_rr #(
      .NUM(NUM_PORTS)
  ) u_pick (
      .request_i(cand),
      .last_i   (last_q),
      .valid_o  (rd_valid_o),
      .grant_o  (gnt_o),
      .pick_o   (pick_idx)
  );

  always_comb begin
    rd_req_o = '0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      rd_req_o = rd_req_o | (gnt_o[e] ? req_i[e] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (rd_valid_o) begin
      last_q <= pick_idx;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  a_grant_with_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> $onehot(gnt_o));

  a_bank_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && rd_req_o.widx != '0 |-> !bank_busy_i[!rd_req_o.widx[0]])
  else $error("tls_xbar_sched: payload read of a bank the writer takes");

  a_last_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(last_q) < NUM_PORTS);
`endif

endmodule
