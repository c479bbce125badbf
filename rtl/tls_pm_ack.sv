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
  // A port links its next marker only once the entry of the previous one is free again, so at
  // most one is in flight. A copy given while it is in flight, or in the cycle it is linked,
  // came after that reset began, so the marker is stale and answers nothing.
  logic [NUM_PORTS-1:1] given;
  logic [NUM_PORTS-1:1] held_q;
  logic [NUM_PORTS-1:1] stale_q;
  logic [NUM_PORTS-1:1] answered;

  assign given = turn_off_valid_i ? turn_off_mask_i : '0;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_marker
    assign answered[p] = ack_in[p] || (marker_in[p] && !stale_q[p]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[p]  <= 1'b0;
        stale_q[p] <= 1'b0;
      end else begin
        if (marker_link_i[p]) begin
          held_q[p] <= 1'b1;
        end else if (marker_in[p]) begin
          held_q[p] <= 1'b0;
        end
        if (given[p] && (marker_link_i[p] || (held_q[p] && !marker_in[p]))) begin
          stale_q[p] <= 1'b1;
        end else if (marker_in[p]) begin
          stale_q[p] <= 1'b0;
        end
      end
    end
  end

  // OWED ANSWERS
  // A copy given in the cycle an older answer of the same port is consumed still owes. Every
  // PME_Turn_Off, forwarded or dropped, leaves a request pending, which is answered once no port
  // owes. One given while a collection is outstanding joins it.
  logic [NUM_PORTS-1:1] owes_q;
  logic [NUM_PORTS-1:1] owes_d;
  logic pending_q;
  logic pending;
  logic ack_now;
  logic ack_q;

  assign owes_d  = (owes_q & ~answered) | given;
  assign pending = pending_q || turn_off_valid_i;
  assign ack_now = pending && (owes_d == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owes_q    <= '0;
      pending_q <= 1'b0;
      ack_q     <= 1'b0;
    end else begin
      owes_q    <= owes_d;
      pending_q <= pending && !ack_now;
      ack_q     <= ack_now;
    end
  end

  assign pme_to_ack_req_o = ack_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_owes_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owes_q != '0) |-> pending_q)
  else $error("tls_pm_ack: ports owe with no PME_Turn_Off pending");

  a_ack_after_turn_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pme_to_ack_req_o |-> $past(pending))
  else $error("tls_pm_ack: PME_TO_Ack without a PME_Turn_Off");

  a_ack_after_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pme_to_ack_req_o |-> (owes_q == '0))
  else $error("tls_pm_ack: PME_TO_Ack while a port still owes");

  a_pending_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q && (owes_q == '0) && !turn_off_valid_i |=> pme_to_ack_req_o)
  else $error("tls_pm_ack: PME_Turn_Off pending with no port owing and no PME_TO_Ack");

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_assert
    a_marker_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) marker_in[p] |-> held_q[p])
    else $error("tls_pm_ack: port %0d reset marker consumed but never linked", p);

    a_marker_single :
    assert property (@(posedge clk_i) disable iff (!rst_ni) marker_link_i[p] |-> !held_q[p])
    else $error("tls_pm_ack: port %0d linked a reset marker while another is in flight", p);

    a_stale_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stale_q[p] |-> held_q[p]);

    a_owes_only_when_given :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(owes_q[p]) |-> $past(given[p]));
  end

  // SAME-CYCLE WINDOWS
  // A link in the cycle the last owed answer is consumed joins the collection instead of
  // following its PME_TO_Ack.
  c_turn_off_link_at_ack_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      turn_off_valid_i && pending_q && ((owes_q & ~answered) == '0));

  // A port that owes a marker opens again no earlier than the cycle its marker link arrives here,
  // and a copy arrives two cycles after its routing, so a copy never meets its port's marker
  // link. The stale marking below is the nearest point.
  a_no_copy_at_marker_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (given & marker_link_i) == '0);

  c_copy_marks_marker_stale :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (given & held_q & ~marker_in) != '0);
`endif

endmodule
