// Equivalence of the downsizer and a copy with one fault, at the ports the handshakes qualify.
module miter (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_i,
    input logic in_valid_i,
    input logic [262:0] in_beat_i,  // tls_beat_t
    input logic in_mark_i,
    input logic out_ready_i
);
  logic g_in_ready, g_mark_sent, g_out_valid, g_sop, g_eop, g_poison;
  logic m_in_ready, m_mark_sent, m_out_valid, m_sop, m_eop, m_poison;
  logic [2:0] g_dwc, m_dwc;
  logic [127:0] g_data, m_data;
  logic init_q = 1'b1;
  gold_ds gold (.clk_i, .rst_ni, .port_rst_i, .in_valid_i, .in_ready_o(g_in_ready), .in_beat_i,
      .in_mark_i, .mark_sent_o(g_mark_sent), .out_valid_o(g_out_valid), .out_ready_i,
      .out_sop_o(g_sop), .out_eop_o(g_eop), .out_dw_count_o(g_dwc), .out_poison_o(g_poison),
      .out_data_o(g_data));
  gate_ds gate (.clk_i, .rst_ni, .port_rst_i, .in_valid_i, .in_ready_o(m_in_ready), .in_beat_i,
      .in_mark_i, .mark_sent_o(m_mark_sent), .out_valid_o(m_out_valid), .out_ready_i,
      .out_sop_o(m_sop), .out_eop_o(m_eop), .out_dw_count_o(m_dwc), .out_poison_o(m_poison),
      .out_data_o(m_data));
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);
  // every output that the transmit handshake qualifies is compared while out_valid_o is high
  always_comb if (!init_q) assert (g_in_ready == m_in_ready && g_out_valid == m_out_valid &&
      g_mark_sent == m_mark_sent && (!g_out_valid || (g_sop == m_sop && g_eop == m_eop &&
      g_dwc == m_dwc && g_poison == m_poison && g_data == m_data)));
endmodule
