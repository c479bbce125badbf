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
  logic [IDX_W-1:0] above_idx;
  logic [IDX_W-1:0] first_idx;
  logic [IDX_W-1:0] pick_idx;
  logic             found_above;

  always_comb begin
    found_above = 1'b0;
    above_idx   = '0;
    first_idx   = '0;
    for (int e = NUM_PORTS - 1; e >= 0; e--) begin
      if (cand[e]) begin
        first_idx = IDX_W'(e);
        if (IDX_W'(e) > last_q) begin
          above_idx   = IDX_W'(e);
          found_above = 1'b1;
        end
      end
    end
    pick_idx = found_above ? above_idx : first_idx;
  end

  always_comb begin
    gnt_o = '0;
    rd_req_o = '0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      if (cand[e] && (pick_idx == IDX_W'(e))) begin
        gnt_o[e] = 1'b1;
        rd_req_o = req_i[e];
      end
    end
  end

  assign rd_valid_o = |cand;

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
