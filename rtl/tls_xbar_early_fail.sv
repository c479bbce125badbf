// Receive failures of one port that have not yet reached its source buffer.
module tls_xbar_early_fail
  import tls_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions use the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic port_rst_i,
    input logic rx_take_i,  // receive beat taken at the edge
    input logic rx_sop_i,
    input logic rx_eop_i,
    input logic rx_err_i,
    input logic [UP_DWC_W-1:0] rx_dw_count_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the length fields are read
    input tls_hdr_dw0_t rx_dw0_i,  // dword 0 of the beat
    /* verilator lint_on UNUSEDSIGNAL */
    input logic buf_take_i,  // word taken by the source buffer
    input logic buf_sop_i,
    input logic buf_eop_i,
    input logic buf_fail_i,
    output logic ahead_o,  // a failed last beat is on its way to the buffer
    output logic writing_o  // and it belongs to the TLP the buffer is writing
);

  // The upsizer, the ingress skid and the three ingress stages hold at most seven words.
  localparam int unsigned DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned DW_W = 12;  // dwords of one TLP, held once past 2047
  localparam logic [10:0] PAGE_DW = 11'd1024;

  // LENGTH CHECK
  // The ingress rule again: a TLP fails when the dwords received differ from the header's count.
  logic [DW_W-1:0] expect_q;
  logic [DW_W-1:0] received_q;
  logic [    10:0] length_dw;
  logic [DW_W-1:0] expect_dw;
  logic [DW_W-1:0] before_dw;
  logic [DW_W-1:0] received_dw;
  logic            rx_failed;

  assign length_dw = (rx_dw0_i.length == '0) ? PAGE_DW : 11'(rx_dw0_i.length);
  assign expect_dw = rx_sop_i ?
      (DW_W'(rx_dw0_i.fmt[1] ? length_dw : 11'd0) + DW_W'(3) + DW_W'(rx_dw0_i.fmt[0])
       + DW_W'(rx_dw0_i.td)) : expect_q;
  assign before_dw = rx_sop_i ? '0 : received_q;
  assign received_dw = before_dw[DW_W-1] ? before_dw : before_dw + DW_W'(rx_dw_count_i);
  assign rx_failed = rx_err_i || (received_dw != expect_dw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q   <= '0;
      received_q <= '0;
    end else if (rx_take_i && !rx_eop_i) begin
      expect_q   <= expect_dw;
      received_q <= received_dw;
    end
  end

  // TLPS IN FLIGHT
  // One verdict per last beat past the edge, oldest in bit 0, and the first beats whose word 0
  // the buffer has not taken yet.
  logic [  DEPTH-1:0] verdict_q;
  logic [COUNT_W-1:0] ends_q;
  logic [COUNT_W-1:0] starts_q;
  logic               end_in;
  logic               end_out;
  logic [  DEPTH-1:0] verdict_d;
  logic [COUNT_W-1:0] ends_kept;

  assign end_in = rx_take_i && rx_eop_i;
  assign end_out = buf_take_i && buf_eop_i;
  assign ends_kept = ends_q - COUNT_W'(end_out);

  always_comb begin
    verdict_d = end_out ? (verdict_q >> 1) : verdict_q;
    if (end_in) begin
      verdict_d[ends_kept[COUNT_W-2:0]] = rx_failed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q <= '0;
      ends_q    <= '0;
      starts_q  <= '0;
    end else if (port_rst_i) begin
      verdict_q <= '0;
      ends_q    <= '0;
      starts_q  <= '0;
    end else begin
      verdict_q <= verdict_d;
      ends_q    <= ends_kept + COUNT_W'(end_in);
      starts_q  <= starts_q + COUNT_W'(rx_take_i && rx_sop_i) - COUNT_W'(buf_take_i && buf_sop_i);
    end
  end

  // Once every started TLP has its word 0 in the buffer, only the TLP being written can own a
  // last beat that is still on its way.
  assign ahead_o   = |verdict_q;
  assign writing_o = (|verdict_q) && (starts_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_verdict_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      end_out |-> ends_q != '0 && verdict_q[0] == buf_fail_i)
  else
    $error("tls_xbar_early_fail: buffer fail flag %0b, edge verdict %0b", buf_fail_i, verdict_q[0]);

  a_ends_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      end_in |-> 32'(ends_kept) < DEPTH);

  a_starts_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || port_rst_i)
      !(buf_take_i && buf_sop_i && !(rx_take_i && rx_sop_i) && starts_q == '0) &&
      !(rx_take_i && rx_sop_i && 32'(starts_q) == DEPTH))
  else $error("tls_xbar_early_fail: word 0 count out of range");

  a_unused_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (verdict_q >> ends_q) == '0);
`endif

endmodule
