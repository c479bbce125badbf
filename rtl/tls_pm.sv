// Link power state machines, port resets and datapath clock enables.
module tls_pm
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic           [NUM_PORTS-1:0]      link_up_i,
    input  tls_link_e      [NUM_PORTS-1:0]      link_state_i,
    input  logic           [NUM_PORTS-1:0]      pm_accept_i,
    input  logic           [NUM_PORTS-1:0]      pm_refuse_i,
    output tls_pm_req_e    [NUM_PORTS-1:0]      pm_req_o,
    output logic           [NUM_PORTS-1:0]      pm_exit_o,
    output logic           [NUM_PORTS-1:0]      hot_reset_out_o,
    input  tls_pm_policy_t [NUM_PORTS-1:0]      pm_policy_i,
    input  logic           [NUM_PORTS-1:0][1:0] aspm_ctl_i,
    input  logic           [NUM_PORTS-1:0]      d3hot_i,
    input  logic           [NUM_PORTS-1:0]      sec_bus_reset_i,
    input  logic           [NUM_PORTS-1:0]      rx_valid_i,
    input  logic           [NUM_PORTS-1:0]      upsize_busy_i,
    input  logic           [NUM_PORTS-1:0]      ingress_busy_i,
    input  logic           [NUM_PORTS-1:0]      rx_complete_i,     // received last word not stored
    input  logic           [NUM_PORTS-1:0]      buf_holds_i,
    input  logic           [NUM_PORTS-1:0]      fc_pending_i,
    input  logic           [NUM_PORTS-1:0]      queued_i,
    input  logic           [NUM_PORTS-1:0]      eg_busy_i,
    input  logic           [NUM_PORTS-1:0]      eg_wake_i,
    input  logic                                turn_off_valid_i,
    input  logic           [NUM_PORTS-1:1]      turn_off_mask_i,
    input  logic           [NUM_PORTS-1:1]      marker_link_i,
    input  logic           [NUM_PORTS-1:0]      marker_owed_i,
    input  logic                                consume_valid_i,
    input  tls_consume_t                        consume_i,
    output logic                                pme_to_ack_req_o,
    output logic           [NUM_PORTS-1:0]      eg_hold_o,
    output logic           [NUM_PORTS-1:0]      port_rst_o,
    output logic           [NUM_PORTS-1:0]      rst_begin_o,
    output logic           [NUM_PORTS-1:0]      port_live_o,
    output logic           [NUM_PORTS-1:0]      dp_clk_en_o
);

  // PORT RESETS
  // Secondary Bus Reset of the upstream bridge resets the internal bus, so every downstream port.
  logic [NUM_PORTS-1:0] port_rst_q;
  logic [NUM_PORTS-1:0] port_rst_d;

  assign port_rst_d[0] = 1'b0;
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_port_rst
    assign port_rst_d[p] = !link_up_i[p] || sec_bus_reset_i[p] || sec_bus_reset_i[0] ||
        (link_state_i[p] == LINK_HOT_RESET);
  end

  // A port closes at once, but its units are cleared only DRAIN_CYCLES later, and not while a
  // TLP it had received completely is still in the upsizer or ingress pipeline. Its word 0 can
  // wait at the buffer input for a free entry for any time. Only a TLP still missing beats is
  // cut off by the clear.
  localparam int unsigned DRAIN_CYCLES = 8;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  logic [NUM_PORTS-1:0][DRAIN_W-1:0] drain_count_q;
  logic [NUM_PORTS-1:0] closing;

  // A drain, once started, runs to the clear even if the condition goes away meanwhile.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_closing
    assign closing[p] = drain_count_q[p] != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_rst_q <= {{(NUM_PORTS - 1) {1'b1}}, 1'b0};
      drain_count_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (port_rst_q[p]) begin
          port_rst_q[p] <= port_rst_d[p];
        end else if (closing[p] || port_rst_d[p]) begin
          if (32'(drain_count_q[p]) != DRAIN_CYCLES - 1) begin
            drain_count_q[p] <= drain_count_q[p] + 1'b1;
          end else if (!rx_complete_i[p]) begin
            port_rst_q[p] <= 1'b1;
            drain_count_q[p] <= '0;
          end
        end
      end
    end
  end

  // A port stays out of live until its reset marker is linked, so no PME_Turn_Off copy is
  // given to it while a marker from before the copy could still count as its answer.
  assign rst_begin_o = port_rst_d & ~port_rst_q & ~closing;
  assign port_rst_o  = port_rst_q;
  assign port_live_o = link_up_i & ~port_rst_q & ~port_rst_d & ~closing & ~marker_owed_i;

  always_comb begin
    hot_reset_out_o = '0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      hot_reset_out_o[p] = sec_bus_reset_i[p] || sec_bus_reset_i[0];
    end
  end

  // ACTIVITY
  logic [NUM_PORTS-1:0] busy_l0s;
  logic [NUM_PORTS-1:0] busy_l1;
  logic [NUM_PORTS-1:0] wake;
  logic [NUM_PORTS-1:0] resetting;
  logic switch_idle;
  logic dsp_receiving;

  assign busy_l0s = queued_i | eg_busy_i | fc_pending_i | eg_wake_i;
  assign busy_l1 = busy_l0s | buf_holds_i | ingress_busy_i | upsize_busy_i | rx_valid_i;

  // A port whose reset has begun but not yet reached its units still has to drain and queue its
  // reset marker, so the switch is not idle.
  assign resetting = closing | (port_rst_d & ~port_rst_q);

  // Traffic entering any downstream port wakes the upstream link before it is even decoded,
  // because nearly all of it heads upstream.
  assign dsp_receiving = |(rx_valid_i[NUM_PORTS-1:1] | upsize_busy_i[NUM_PORTS-1:1] |
                           ingress_busy_i[NUM_PORTS-1:1]);
  assign wake = (queued_i | eg_wake_i | fc_pending_i) | {{(NUM_PORTS - 1) {1'b0}}, dsp_receiving};
  assign switch_idle = !(|(busy_l1 | resetting));

  // CLOCK ENABLES
  // Only the upsizer, the ingress pipeline, the egress stream and the downsizer run on the gated
  // clock. The source buffer and the credit logic run on clk_i, so what they hold keeps no gate
  // open. A port in reset gets one edge to clear its gated units and then stops.
  logic [NUM_PORTS-1:0] rst_cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_cleared_q <= '0;
    end else begin
      rst_cleared_q <= port_rst_q;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      dp_clk_en_o[p] = rx_valid_i[p] || upsize_busy_i[p] || ingress_busy_i[p] || queued_i[p] ||
          eg_busy_i[p] || closing[p] || (port_rst_q[p] && !rst_cleared_q[p]) ||
          !pm_policy_i[p].clock_gate_en;
    end
  end

  // PORT MACHINES
  logic up_asleep;
  logic [NUM_PORTS-1:1] asleep;
  logic dsp_all_asleep;

  // A downstream port counts as down only while its reset condition holds. One whose link has
  // just come up is awake, even though the switch still holds it in reset for a cycle.
  assign dsp_all_asleep = &(asleep[NUM_PORTS-1:1] | port_rst_d[NUM_PORTS-1:1]);

  // The upstream L1 timer counts cycles of a fully idle switch, and any downstream port that
  // wakes pulls the upstream port out of L1 with it.
  tls_pm_port u_up_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .live_i      (port_live_o[0]),
      .link_state_i(link_state_i[0]),
      .pm_accept_i (pm_accept_i[0]),
      .pm_refuse_i (pm_refuse_i[0]),
      .l0s_entry_i (pm_policy_i[0].l0s_entry),
      .l1_entry_i  (pm_policy_i[0].l1_entry),
      .hysteresis_i(pm_policy_i[0].hysteresis),
      .aspm_ctl_i  (aspm_ctl_i[0]),
      .d3hot_i     (d3hot_i[0]),
      .idle_l0s_i  (!busy_l0s[0]),
      .idle_l1_i   (switch_idle),
      .l1_allow_i  (dsp_all_asleep),
      .wake_i      (wake[0]),
      .l1_wake_i   (!dsp_all_asleep),
      .pm_req_o    (pm_req_o[0]),
      .pm_exit_o   (pm_exit_o[0]),
      .hold_o      (eg_hold_o[0]),
      .asleep_o    (up_asleep)
  );

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_dn_port
    tls_pm_port u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .live_i      (port_live_o[p]),
        .link_state_i(link_state_i[p]),
        .pm_accept_i (pm_accept_i[p]),
        .pm_refuse_i (pm_refuse_i[p]),
        .l0s_entry_i (pm_policy_i[p].l0s_entry),
        .l1_entry_i  (pm_policy_i[p].l1_entry),
        .hysteresis_i(pm_policy_i[p].hysteresis),
        .aspm_ctl_i  (aspm_ctl_i[p]),
        .d3hot_i     (d3hot_i[p]),
        .idle_l0s_i  (!busy_l0s[p]),
        .idle_l1_i   (!busy_l1[p]),
        .l1_allow_i  (1'b1),
        .wake_i      (wake[p]),
        .l1_wake_i   (1'b0),
        .pm_req_o    (pm_req_o[p]),
        .pm_exit_o   (pm_exit_o[p]),
        .hold_o      (eg_hold_o[p]),
        .asleep_o    (asleep[p])
    );
  end

  // PME_TO_ACK COLLECTION
  // Port 0's buffer queues a copy only for ports live when it takes the PME_Turn_Off, so every
  // port in the link's mask owes. One whose reset condition appears in the link cycle has its
  // copy queued as well, and its reset marker answers for it.
  tls_pm_ack #(
      .CFG(CFG)
  ) u_ack (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .turn_off_valid_i(turn_off_valid_i),
      .turn_off_mask_i (turn_off_mask_i),
      .marker_link_i   (marker_link_i),
      .consume_valid_i (consume_valid_i),
      .consume_i       (consume_i),
      .pme_to_ack_req_o(pme_to_ack_req_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_upstream_never_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !port_rst_o[0]);

  a_live_not_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (port_live_o & port_rst_o) == '0);

  a_consume_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      consume_valid_i |-> 32'(consume_i.src) < NUM_PORTS)
  else $error("tls_pm: consumed message from port %0d", consume_i.src);

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_assert_marker
    a_marker_after_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        marker_owed_i[p]
    ) |-> $past(
        port_rst_o[p]
    ))
    else $error("tls_pm: port %0d owes a reset marker with no reset", p);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert
    a_clock_on_while_holding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        queued_i[p] || eg_busy_i[p] || rx_valid_i[p] || ingress_busy_i[p] || upsize_busy_i[p]
        |-> dp_clk_en_o[p])
    else $error("tls_pm: port %0d clock gated while it holds traffic", p);

    a_hold_while_requesting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pm_req_o[p] != PM_REQ_NONE || pm_exit_o[p] |-> eg_hold_o[p])
    else $error("tls_pm: port %0d may start a TLP during a power transition", p);
  end

  a_downstream_wake_reaches_upstream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      up_asleep && !dsp_all_asleep && port_live_o[0] |=> pm_exit_o[0])
  else $error("tls_pm: downstream port left L1 without waking the upstream port");

  a_upstream_l1_coordinated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      pm_req_o[0] == PM_REQ_L1
  ) |-> $past(
      dsp_all_asleep && switch_idle
  ))
  else $error("tls_pm: upstream L1 requested while the switch was busy");
`endif

endmodule
