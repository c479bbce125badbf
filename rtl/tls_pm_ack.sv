// PME_TO_Ack collection from the downstream ports after a PME_Turn_Off.
module tls_pm_ack
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic turn_off_valid_i,  // PME_Turn_Off from port 0 linked or dropped
    input logic [NUM_PORTS-1:1] turn_off_mask_i,  // downstream ports given a copy
    input logic [NUM_PORTS-1:1] marker_link_i,  // reset marker linked toward port 0
    input logic consume_valid_i,
    input tls_consume_t consume_i,
    output logic pme_to_ack_req_o
);

  // Every reset marker in flight holds a header entry of its port.
  localparam int unsigned MARKER_W = $clog2(CFG.dn_hdr_entries + 1);

  // CONSUMED ANSWERS
  logic [NUM_PORTS-1:1] ack_in;
  logic [NUM_PORTS-1:1] marker_in;

  always_comb begin
    ack_in = '0;
    marker_in = '0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (consume_valid_i && (consume_i.src == PORT_W'(p))) begin
        marker_in[p] = consume_i.marker;
        ack_in[p] = !consume_i.marker && (consume_i.code == MSG_PME_TO_ACK);
      end
    end
  end

  // RESET MARKERS IN FLIGHT
  // A marker queued before its port was given the copy answers nothing, because its reset came
  // before the PME_Turn_Off. Such markers are counted when the copy is linked and skipped.
  logic [NUM_PORTS-1:1][MARKER_W-1:0] markers_q;
  logic [NUM_PORTS-1:1][MARKER_W-1:0] stale_q;
  logic [NUM_PORTS-1:1] answered;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_marker
    assign answered[p] = ack_in[p] || (marker_in[p] && (stale_q[p] == '0));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        markers_q[p] <= '0;
        stale_q[p]   <= '0;
      end else begin
        markers_q[p] <= markers_q[p] + MARKER_W'(marker_link_i[p]) - MARKER_W'(marker_in[p]);
        if (turn_off_valid_i && turn_off_mask_i[p]) begin
          stale_q[p] <= markers_q[p] - MARKER_W'(marker_in[p]);
        end else if (marker_in[p] && (stale_q[p] != '0)) begin
          stale_q[p] <= stale_q[p] - 1'b1;
        end
      end
    end
  end

  // OWED ANSWERS
  // A copy linked in the cycle an older answer of the same port is consumed still owes.
  logic [NUM_PORTS-1:1] owes_q;
  logic [NUM_PORTS-1:1] owes_d;
  logic [NUM_PORTS-1:1] given;
  logic round_q;
  logic round_done;
  logic none_live;
  logic ack_q;

  assign given = turn_off_valid_i ? turn_off_mask_i : '0;
  assign owes_d = (owes_q & ~answered) | given;
  assign round_done = round_q && (owes_d == '0);
  assign none_live = turn_off_valid_i && (turn_off_mask_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owes_q  <= '0;
      round_q <= 1'b0;
      ack_q   <= 1'b0;
    end else begin
      owes_q  <= owes_d;
      round_q <= owes_d != '0;
      ack_q   <= round_done || none_live;
    end
  end

  assign pme_to_ack_req_o = ack_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_round_owes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) round_q == (owes_q != '0));

  a_ack_after_turn_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pme_to_ack_req_o |-> $past(
      round_q || turn_off_valid_i
  ))
  else $error("tls_pm_ack: PME_TO_Ack without a PME_Turn_Off");

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_assert
    a_marker_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) marker_in[p] |-> markers_q[p] != '0)
    else $error("tls_pm_ack: port %0d reset marker consumed but never linked", p);

    a_marker_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        marker_link_i[p] && !marker_in[p] |-> markers_q[p] != '1)
    else $error("tls_pm_ack: port %0d has more reset markers in flight than entries", p);

    a_stale_within_markers :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stale_q[p] <= markers_q[p]);

    a_owes_only_when_given :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(owes_q[p]) |-> $past(given[p]));
  end
`endif

endmodule
