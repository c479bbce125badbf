// Splits 256-bit egress words into 128-bit downstream transmit beats.
module tls_xbar_downsize
  import tls_pkg::*;
(
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions use the reset in disable iff
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      port_rst_i,
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  tls_beat_t                 in_beat_i,       // err carries the poison flag
    input  logic                      in_mark_i,
    output logic                      mark_sent_o,     // first beat of a marked word taken
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output logic                      out_sop_o,
    output logic                      out_eop_o,
    output logic      [ DN_DWC_W-1:0] out_dw_count_o,
    output logic                      out_poison_o,
    output logic      [DN_DATA_W-1:0] out_data_o
);

  localparam logic [UP_DWC_W-1:0] HALF_DWC = UP_DWC_W'(DN_DATA_W / 32);

  // WORD REGISTER
  logic      word_valid_q;
  logic      upper_q;  // lower half sent
  tls_beat_t word_q;
  logic      mark_q;
  logic      two_beats;
  logic      last_beat;
  logic      out_fire;
  logic      in_fire;

  assign two_beats = word_q.dw_count > HALF_DWC;
  assign last_beat = !two_beats || upper_q;
  assign out_fire = out_valid_o && out_ready_i;

  // The next word is taken while the last beat of this one leaves, so beats flow back to back.
  assign in_ready_o = !port_rst_i && (!word_valid_q || (out_ready_i && last_beat));
  assign in_fire = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      upper_q <= 1'b0;
      mark_q <= 1'b0;
    end else if (port_rst_i) begin
      word_valid_q <= 1'b0;
      upper_q <= 1'b0;
      mark_q <= 1'b0;
    end else if (in_fire) begin
      word_valid_q <= 1'b1;
      upper_q <= 1'b0;
      mark_q <= in_mark_i;
    end else if (out_fire) begin
      word_valid_q <= !last_beat;
      upper_q <= !last_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      word_q <= in_beat_i;
    end
  end

  // BEAT FIELDS
  assign out_valid_o = word_valid_q;
  assign out_sop_o = word_q.sop && !upper_q;
  assign out_eop_o = word_q.eop && last_beat;
  assign out_poison_o = word_q.err && last_beat;
  assign mark_sent_o = out_fire && mark_q && !upper_q;
  assign out_data_o = upper_q ? word_q.data[WORD_W-1:DN_DATA_W] : word_q.data[DN_DATA_W-1:0];

  always_comb begin
    if (!last_beat) begin
      out_dw_count_o = DN_DWC_W'(HALF_DWC);
    end else if (two_beats) begin
      out_dw_count_o = DN_DWC_W'(word_q.dw_count - HALF_DWC);
    end else begin
      out_dw_count_o = DN_DWC_W'(word_q.dw_count);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ) && $stable(
      out_eop_o
  ));

  a_in_dw_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_beat_i.dw_count != '0 && 32'(in_beat_i.dw_count) <= WORD_DW)
  else $error("tls_xbar_downsize: word with %0d dwords", in_beat_i.dw_count);

  a_in_full_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_beat_i.eop |-> 32'(in_beat_i.dw_count) == WORD_DW);

  a_mark_on_sop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_mark_i |-> in_beat_i.sop);

  a_poison_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_beat_i.err |-> in_beat_i.eop);
`endif

endmodule
