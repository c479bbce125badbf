// Link partner credits of one port, as seen by its egress.
module tls_credit_partner
  import tls_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                port_rst_i,
    input  logic                                fc_in_valid_i,
    input  logic                                fc_in_init_i,
    input  tls_class_e                          fc_in_type_i,
    input  logic              [    HCRED_W-1:0] fc_in_hdr_i,
    input  logic              [    DCRED_W-1:0] fc_in_data_i,
    output tls_credit_avail_t [NUM_CLASSES-1:0] eg_avail_o,
    input  logic                                eg_consume_valid_i,
    input  tls_credit_use_t                     eg_consume_i,
    input  logic                                eg_refund_valid_i,
    input  tls_credit_use_t                     eg_refund_i
);

  // LIMITS AND CONSUMED COUNTS
  logic [NUM_CLASSES-1:0] init_done_q;
  logic [NUM_CLASSES-1:0] hdr_inf_q;
  logic [NUM_CLASSES-1:0] data_inf_q;
  logic [NUM_CLASSES-1:0][HCRED_W-1:0] limit_hdr_q;
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] limit_data_q;
  logic [NUM_CLASSES-1:0][HCRED_W-1:0] used_hdr_q;
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] used_data_q;

  logic [NUM_CLASSES-1:0] fc_here;
  logic [NUM_CLASSES-1:0][HCRED_W-1:0] hdr_delta;
  logic [NUM_CLASSES-1:0][DCRED_W-1:0] data_delta;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      logic consume_here;
      logic refund_here;
      fc_here[c] = fc_in_valid_i && (fc_in_type_i == tls_class_e'(c));
      consume_here = eg_consume_valid_i && (eg_consume_i.cls == tls_class_e'(c));
      refund_here = eg_refund_valid_i && (eg_refund_i.cls == tls_class_e'(c));
      hdr_delta[c] = HCRED_W'(consume_here) - HCRED_W'(refund_here);
      data_delta[c] = (consume_here ? DCRED_W'(eg_consume_i.dcred) : '0) -
          (refund_here ? DCRED_W'(eg_refund_i.dcred) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= '0;
      hdr_inf_q    <= '0;
      data_inf_q   <= '0;
      limit_hdr_q  <= '0;
      limit_data_q <= '0;
      used_hdr_q   <= '0;
      used_data_q  <= '0;
    end else if (port_rst_i) begin
      init_done_q  <= '0;
      hdr_inf_q    <= '0;
      data_inf_q   <= '0;
      limit_hdr_q  <= '0;
      limit_data_q <= '0;
      used_hdr_q   <= '0;
      used_data_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (fc_here[c] && fc_in_init_i) begin
          init_done_q[c]  <= 1'b1;
          hdr_inf_q[c]    <= (fc_in_hdr_i == '0);
          data_inf_q[c]   <= (fc_in_data_i == '0);
          limit_hdr_q[c]  <= fc_in_hdr_i;
          limit_data_q[c] <= fc_in_data_i;
          used_hdr_q[c]   <= '0;
          used_data_q[c]  <= '0;
        end else begin
          if (fc_here[c]) begin
            limit_hdr_q[c]  <= fc_in_hdr_i;
            limit_data_q[c] <= fc_in_data_i;
          end
          used_hdr_q[c]  <= used_hdr_q[c] + hdr_delta[c];
          used_data_q[c] <= used_data_q[c] + data_delta[c];
        end
      end
    end
  end

  // AVAILABLE CREDITS
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (init_done_q[c]) begin
        eg_avail_o[c].hdr      = limit_hdr_q[c] - used_hdr_q[c];
        eg_avail_o[c].data     = limit_data_q[c] - used_data_q[c];
        eg_avail_o[c].hdr_inf  = hdr_inf_q[c];
        eg_avail_o[c].data_inf = data_inf_q[c];
      end else begin
        eg_avail_o[c] = '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  tls_credit_avail_t consume_avail;

  assign consume_avail = eg_avail_o[eg_consume_i.cls];

  a_fc_type_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fc_in_valid_i |-> fc_in_type_i != 2'd3);

  a_consume_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      eg_consume_valid_i |-> (consume_avail.hdr_inf || consume_avail.hdr != '0) &&
      (consume_avail.data_inf || consume_avail.data >= DCRED_W'(eg_consume_i.dcred)))
  else
    $error("tls_credit_partner: class %0d consumed beyond the partner's credits", eg_consume_i.cls);
`endif

endmodule
