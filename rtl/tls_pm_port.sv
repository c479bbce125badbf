// ASPM state machine of one port with its entry timers and refusal hysteresis.
module tls_pm_port
  import tls_pkg::*;
#(
    localparam int unsigned TIMER_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,
    input tls_link_e link_state_i,
    input logic pm_accept_i,
    input logic pm_refuse_i,
    input logic [TIMER_W-1:0] l0s_entry_i,
    input logic [TIMER_W-1:0] l1_entry_i,
    input logic [TIMER_W-1:0] hysteresis_i,
    input logic [1:0] aspm_ctl_i,  // Link Control ASPM L1, L0s
    input logic d3hot_i,  // bridge in D3hot, L1 without the ASPM timer
    input logic idle_l0s_i,
    input logic idle_l1_i,
    input logic l1_allow_i,  // coordination beyond this port lets L1 start
    input logic wake_i,
    input logic l1_wake_i,  // wakes the port only out of L1 and its request
    output tls_pm_req_e pm_req_o,
    output logic pm_exit_o,
    output logic hold_o,
    output logic asleep_o  // in L1, as the link shows
);

  typedef enum logic [2:0] {
    ST_DOWN = 3'd0,
    ST_L0 = 3'd1,
    ST_L0S_REQ = 3'd2,
    ST_L0S = 3'd3,
    ST_L1_REQ = 3'd4,
    ST_L1 = 3'd5,
    ST_EXIT = 3'd6
  } state_e;

  state_e state_q;
  state_e state_d;

  // IDLE TIMERS
  logic [TIMER_W-1:0] l0s_count_q;
  logic [TIMER_W-1:0] l1_count_q;
  logic [TIMER_W-1:0] holdoff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l0s_count_q <= '0;
      l1_count_q  <= '0;
    end else begin
      if (!live_i || !idle_l0s_i) begin
        l0s_count_q <= '0;
      end else if (l0s_count_q != '1) begin
        l0s_count_q <= l0s_count_q + 1'b1;
      end
      if (!live_i || !idle_l1_i) begin
        l1_count_q <= '0;
      end else if (l1_count_q != '1) begin
        l1_count_q <= l1_count_q + 1'b1;
      end
    end
  end

  logic requesting;
  logic refused;
  logic l0s_due;
  logic l1_due;
  logic wake;
  logic link_low;

  assign requesting = (state_q == ST_L0S_REQ) || (state_q == ST_L1_REQ);
  assign refused = requesting && pm_refuse_i && !pm_accept_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q <= '0;
    end else if (!live_i) begin
      holdoff_q <= '0;
    end else if (refused) begin
      holdoff_q <= hysteresis_i;
    end else if (holdoff_q != '0) begin
      holdoff_q <= holdoff_q - 1'b1;
    end
  end

  assign l0s_due = aspm_ctl_i[0] && idle_l0s_i && (l0s_count_q >= l0s_entry_i) && (holdoff_q == '0);
  assign l1_due = idle_l1_i && l1_allow_i && (holdoff_q == '0) &&
      ((aspm_ctl_i[1] && (l1_count_q >= l1_entry_i)) || d3hot_i);
  assign wake = wake_i || (l1_wake_i && (state_q == ST_L1_REQ || state_q == ST_L1));
  assign link_low = (link_state_i == LINK_L0S) || (link_state_i == LINK_L1);

  // ACCEPTED ENTRY
  // After an accept the link may still show L0 for a few cycles. Until it shows the low state,
  // L0 on the link must not be taken as the end of an exit.
  logic entering_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entering_q <= 1'b0;
    end else if (!live_i || link_low) begin
      entering_q <= 1'b0;
    end else if (pm_accept_i) begin
      entering_q <= 1'b1;
    end
  end

  logic back_in_l0;

  assign back_in_l0 = (link_state_i == LINK_L0) && !entering_q && !pm_accept_i;

  // STATE MACHINE
  // A request stays up until the partner answers. Work arriving meanwhile is held, and an accepted
  // state is left again at once.
  always_comb begin
    state_d = state_q;
    if (!live_i) begin
      state_d = ST_DOWN;
    end else begin
      unique case (state_q)
        ST_DOWN: state_d = ST_L0;
        ST_L0: begin
          if (link_low && wake) begin
            state_d = ST_EXIT;
          end else if (link_state_i == LINK_L0 && l1_due) begin
            state_d = ST_L1_REQ;
          end else if (link_state_i == LINK_L0 && l0s_due) begin
            state_d = ST_L0S_REQ;
          end
        end
        ST_L0S_REQ: begin
          if (pm_accept_i) begin
            state_d = ST_L0S;
          end else if (pm_refuse_i) begin
            state_d = ST_L0;
          end
        end
        ST_L1_REQ: begin
          if (pm_accept_i) begin
            state_d = ST_L1;
          end else if (pm_refuse_i) begin
            state_d = ST_L0;
          end
        end
        // L0s is left for L1 once the L1 timer runs out, since L1 is entered from L0 only.
        ST_L0S: begin
          if (wake || l1_due) begin
            state_d = ST_EXIT;
          end else if (back_in_l0) begin
            state_d = ST_L0;
          end
        end
        ST_L1: begin
          if (wake) begin
            state_d = ST_EXIT;
          end else if (back_in_l0) begin
            state_d = ST_L0;
          end
        end
        // An exit from L0s made for L1 requests it in the cycle the link is back, to keep the
        // upstream L1 bound.
        ST_EXIT: begin
          if (back_in_l0 && l1_due) begin
            state_d = ST_L1_REQ;
          end else if (back_in_l0) begin
            state_d = ST_L0;
          end
        end
        default: state_d = ST_DOWN;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_DOWN;
    end else begin
      state_q <= state_d;
    end
  end

  // OUTPUTS
  always_comb begin
    unique case (state_q)
      ST_L0S_REQ: pm_req_o = PM_REQ_L0S;
      ST_L1_REQ: pm_req_o = PM_REQ_L1;
      default: pm_req_o = PM_REQ_NONE;
    endcase
  end

  assign pm_exit_o = (state_q == ST_EXIT);
  assign hold_o = (state_q != ST_L0) || (link_state_i != LINK_L0);
  assign asleep_o = (state_q == ST_L1) && (link_state_i == LINK_L1) && !entering_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_accept_xor_refuse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pm_accept_i && pm_refuse_i))
  else $error("tls_pm_port: partner accepted and refused in one cycle");

  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_i && pm_req_o != PM_REQ_NONE && !pm_accept_i && !pm_refuse_i
      |=> pm_req_o == $past(
      pm_req_o
  ))
  else $error("tls_pm_port: power request dropped before an answer");

  a_no_request_during_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pm_exit_o && pm_req_o != PM_REQ_NONE));

  a_request_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      pm_req_o != PM_REQ_NONE
  ) |-> $past(
      idle_l0s_i
  ))
  else $error("tls_pm_port: power request raised while traffic was queued");

  a_hold_outside_l0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_state_i != LINK_L0 |-> hold_o);

  a_wake_leads_to_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_i && wake && link_low && state_q != ST_DOWN |=> pm_exit_o)
  else $error("tls_pm_port: sleeping port not woken by arriving work");
`endif

endmodule
