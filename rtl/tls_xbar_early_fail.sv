// Receive failures of one port that have not yet reached its source buffer.
module tls_xbar_early_fail (
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions use the reset in disable iff
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic port_rst_i,
    input  logic rx_start_i,    // first beat of a TLP taken at the receive edge
    input  logic rx_fail_i,     // last beat taken there with the RX error flag
    input  logic buf_start_i,   // word 0 taken by the source buffer
    input  logic buf_fail_i,    // last word taken there with rx_err
    output logic ahead_o,       // a failed last beat is on its way to the buffer
    output logic writing_o      // and it belongs to the TLP the buffer is writing
);

  // The upsizer, the ingress skid and the three ingress stages hold at most seven words.
  localparam int unsigned COUNT_W = 4;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // WORDS IN FLIGHT
  logic [COUNT_W-1:0] starts_q;  // first beats past the edge, word 0 not yet in the buffer
  logic [COUNT_W-1:0] fails_q;  // failed last beats past the edge, not yet in the buffer

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starts_q <= '0;
      fails_q  <= '0;
    end else if (port_rst_i) begin
      starts_q <= '0;
      fails_q  <= '0;
    end else begin
      starts_q <= starts_q + COUNT_W'(rx_start_i) - COUNT_W'(buf_start_i);
      fails_q  <= fails_q + COUNT_W'(rx_fail_i) - COUNT_W'(buf_fail_i);
    end
  end

  // Once every started TLP has its word 0 in the buffer, only the TLP being written can own a
  // failed last beat that is still on its way.
  assign ahead_o   = fails_q != '0;
  assign writing_o = (fails_q != '0) && (starts_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      !(buf_start_i && !rx_start_i && starts_q == '0) &&
      !(rx_start_i && !buf_start_i && starts_q == COUNT_MAX))
  else $error("tls_xbar_early_fail: word 0 count out of range");

  a_fail_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      !(buf_fail_i && !rx_fail_i && fails_q == '0) &&
      !(rx_fail_i && !buf_fail_i && fails_q == COUNT_MAX))
  else $error("tls_xbar_early_fail: failed last word count out of range");
`endif

endmodule
