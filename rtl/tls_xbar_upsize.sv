// Pairs 128-bit downstream receive beats into 256-bit words.
module tls_xbar_upsize
  import tls_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 5
) (
    input  logic                      clk_i,          // gated datapath clock of the port
    /* verilator lint_off SYNCASYNCNET */  // assertions use the reset in disable iff
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      port_rst_i,     // synchronous clear of this port
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  logic                      in_sop_i,
    input  logic                      in_eop_i,
    input  logic      [ DN_DWC_W-1:0] in_dw_count_i,  // 1 to 4 valid dwords
    input  logic                      in_err_i,
    input  logic      [DN_DATA_W-1:0] in_data_i,
    input  logic      [NUM_PORTS-1:0] port_open_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output tls_beat_t                 out_beat_o,
    output logic      [NUM_PORTS-1:0] out_open_o,     // ports open when the word was completed
    output logic      [NUM_PORTS-1:0] held_o,         // open ports of a word 0 in the output
    output logic                      busy_o          // half a word held
);

  localparam logic [UP_DWC_W-1:0] HALF_DWC = UP_DWC_W'(DN_DATA_W / 32);

  // HALF WORD
  logic                      half_q;
  logic                      half_sop_q;
  logic      [DN_DATA_W-1:0] half_data_q;
  logic                      out_valid_q;
  tls_beat_t                 out_q;
  logic      [NUM_PORTS-1:0] out_open_q;
  logic                      take;
  logic                      complete;
  tls_beat_t                 word;

  // Ready looks only at the output register, so it never waits on the incoming beat.
  assign in_ready_o = !port_rst_i && (!out_valid_q || out_ready_i);
  assign take = in_valid_i && in_ready_o;
  assign complete = take && (half_q || in_eop_i);

  always_comb begin
    word.eop = in_eop_i;
    word.err = in_err_i;
    if (half_q) begin
      word.sop = half_sop_q;
      word.dw_count = HALF_DWC + UP_DWC_W'(in_dw_count_i);
      word.data = {in_data_i, half_data_q};
    end else begin
      word.sop = in_sop_i;
      word.dw_count = UP_DWC_W'(in_dw_count_i);
      word.data = {{(WORD_W - DN_DATA_W) {1'b0}}, in_data_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
      half_sop_q <= 1'b0;
    end else if (port_rst_i) begin
      half_q <= 1'b0;
      half_sop_q <= 1'b0;
    end else if (take) begin
      half_q <= !complete;
      half_sop_q <= in_sop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !complete) begin
      half_data_q <= in_data_i;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (port_rst_i) begin
      out_valid_q <= 1'b0;
    end else if (complete) begin
      out_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (complete) begin
      out_q <= word;
    end
  end

  // The first 256 bits of a TLP count as taken when word 0 is completed here, so the open
  // ports are recorded in that cycle and travel with the word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= '0;
    end else if (complete) begin
      out_open_q <= port_open_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_beat_o = out_q;
  assign out_open_o = out_open_q;
  assign held_o = (out_valid_q && out_q.sop) ? out_open_q : '0;
  assign busy_o = half_q || out_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_beat_o
  ) && $stable(
      out_open_o
  ));

  a_held_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_o != '0 |-> out_valid_o && out_beat_o.sop)
  else $error("tls_xbar_upsize: open ports shown without a word 0");

  a_in_dw_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_dw_count_i != '0 && 32'(in_dw_count_i) <= DN_DATA_W / 32)
  else $error("tls_xbar_upsize: receive beat with %0d dwords", in_dw_count_i);

  a_in_full_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_eop_i |-> UP_DWC_W'(in_dw_count_i) == HALF_DWC);

  a_sop_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && half_q |-> !in_sop_i)
  else $error("tls_xbar_upsize: TLP starts in the upper half of a word");

  // The port closes in the cycle its reset condition appears, before this unit is reset, and
  // takes an offered beat away. That is the only withdrawal, and the port stays closed until
  // the reset.
  logic in_wait_q;  // a beat offered and not taken
  logic in_gone_q;  // an offered beat was withdrawn since the last reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wait_q <= 1'b0;
      in_gone_q <= 1'b0;
    end else if (port_rst_i) begin
      in_wait_q <= 1'b0;
      in_gone_q <= 1'b0;
    end else begin
      in_wait_q <= in_valid_i && !in_ready_o;
      if (in_wait_q && !in_valid_i) begin
        in_gone_q <= 1'b1;
      end
    end
  end

  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      in_valid_i && !in_ready_o |=> !in_valid_i || $stable(
      in_data_i
  ));

  a_in_closed_after_withdrawal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i) in_gone_q |-> !in_valid_i)
  else $error("tls_xbar_upsize: receive beat offered after a withdrawal without a reset");
`endif

endmodule
