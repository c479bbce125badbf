// Five-port PCI Express switch core: one upstream and CFG.num_dsp downstream ports.
module tls_switch
  import tls_pkg::*;
#(
    parameter tls_cfg_t CFG = CFG_DEFAULT,
    parameter type up_req_t = tls_up_req_t,
    parameter type up_rsp_t = tls_up_rsp_t,
    parameter type dn_req_t = tls_dn_req_t,
    parameter type dn_rsp_t = tls_dn_rsp_t,
    localparam int unsigned NUM_PORTS = CFG.num_dsp + 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      test_en_i,
    input  up_req_t                   up_req_i,
    output up_rsp_t                   up_rsp_o,
    input  dn_req_t [CFG.num_dsp-1:0] dn_req_i,
    output dn_rsp_t [CFG.num_dsp-1:0] dn_rsp_o
);

  // RESETS
  localparam int unsigned SYNC_STAGES = 2;

  logic por_rst_n;
  logic core_rst_n;
  logic link_reset;  // whole-switch reset condition, this cycle
  logic core_run_q;  // no whole-switch reset condition last cycle
  logic sticky_hold;

  tls_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_por_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(por_rst_n)
  );

  // Upstream link down or hot reset resets everything but the sticky error bits.
  assign link_reset = !up_req_i.link_up || up_req_i.hot_reset ||
      (up_req_i.link_state == LINK_HOT_RESET);

  // The synchronizer clear comes from one flop, never from the decode. A skewed link_state
  // change such as recovery to L0 can show the hot reset code for a moment, and that glitch
  // would otherwise clear the core.
  always_ff @(posedge clk_i or negedge por_rst_n) begin
    if (!por_rst_n) begin
      core_run_q <= 1'b0;
    end else begin
      core_run_q <= !link_reset;
    end
  end

  // The sticky AER registers hold in every cycle core_rst_n can fall.
  assign sticky_hold = !core_run_q;

  tls_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_core_sync (
      .clk_i (clk_i),
      .rst_ni(core_run_q),
      .rst_no(core_rst_n)
  );

  // DOWNSTREAM HOT RESET
  // An upstream DL_Down or the hot reset link state sends a hot reset on every downstream port
  // from the next cycle to the last cycle before the core leaves the reset it caused, which is
  // SYNC_STAGES + 1 cycles after the condition ends.
  logic                   up_down;
  logic [SYNC_STAGES-1:0] up_down_q;
  logic                   dn_hot_reset_q;

  assign up_down = !up_req_i.link_up || (up_req_i.link_state == LINK_HOT_RESET);

  always_ff @(posedge clk_i or negedge por_rst_n) begin
    if (!por_rst_n) begin
      up_down_q      <= '0;
      dn_hot_reset_q <= 1'b0;
    end else begin
      up_down_q      <= {up_down_q[SYNC_STAGES-2:0], up_down};
      dn_hot_reset_q <= up_down || (up_down_q != '0);
    end
  end

  // The clock gates stay open while the upstream link asks for a core reset and through the
  // first cycle with core_rst_n high. They take this from the link inputs and flops of their
  // own, never from core_rst_n, which fans out to every register and has no buffer tree as a
  // data net before placement.
  localparam int unsigned GATE_HOLD = SYNC_STAGES + 2;

  logic [GATE_HOLD-1:0] gate_hold_q;
  logic                 gate_force;

  always_ff @(posedge clk_i or negedge por_rst_n) begin
    if (!por_rst_n) begin
      gate_hold_q <= '1;
    end else begin
      gate_hold_q <= {gate_hold_q[GATE_HOLD-2:0], link_reset};
    end
  end

  assign gate_force = link_reset || (gate_hold_q != '0);

  // A port shows no handshake while any of its resets is in force. The open flag keeps
  // core_rst_n off every data path, because that net is the asynchronous reset of every
  // core register. The flag rises on the first clock after the core reset, and the link
  // inputs close the ports in the very cycle a reset condition appears. core_run_q keeps them
  // closed from the next cycle, so the handshakes never wait for the untimed clear of the open
  // flag through the core reset tree.
  logic up_open;
  logic core_open_q;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_open_q <= 1'b0;
    end else begin
      core_open_q <= 1'b1;
    end
  end

  assign up_open = core_open_q && core_run_q && !link_reset;

  // PORT SIGNALS, PORT 0 UPSTREAM
  logic        [NUM_PORTS-1:0]              rx_valid;
  logic        [NUM_PORTS-1:0]              rx_ready;
  tls_beat_t   [NUM_PORTS-1:0]              rx_beat;
  logic        [NUM_PORTS-1:0]              tx_valid;
  logic        [NUM_PORTS-1:0]              tx_ready;
  tls_beat_t   [NUM_PORTS-1:0]              tx_beat;
  logic        [NUM_PORTS-1:0]              fc_in_valid;
  logic        [NUM_PORTS-1:0]              fc_in_init;
  tls_class_e  [NUM_PORTS-1:0]              fc_in_type;
  logic        [NUM_PORTS-1:0][HCRED_W-1:0] fc_in_hdr;
  logic        [NUM_PORTS-1:0][DCRED_W-1:0] fc_in_data;
  logic        [NUM_PORTS-1:0]              fc_out_valid;
  logic        [NUM_PORTS-1:0]              fc_out_ready;
  tls_class_e  [NUM_PORTS-1:0]              fc_out_type;
  logic        [NUM_PORTS-1:0][HCRED_W-1:0] fc_out_hdr;
  logic        [NUM_PORTS-1:0][DCRED_W-1:0] fc_out_data;
  logic        [NUM_PORTS-1:0]              fc_init_ready;
  logic        [NUM_PORTS-1:0]              link_up;
  tls_link_e   [NUM_PORTS-1:0]              link_state;
  logic        [NUM_PORTS-1:0]              pm_accept;
  logic        [NUM_PORTS-1:0]              pm_refuse;
  tls_pm_req_e [NUM_PORTS-1:0]              pm_req;
  logic        [NUM_PORTS-1:0]              pm_exit;
  logic        [NUM_PORTS-1:0]              hot_reset_out;
  logic        [NUM_PORTS-1:0]              dp_clk;
  logic        [NUM_PORTS-1:0]              dp_clk_en;
  logic        [NUM_PORTS-1:0]              port_rst;
  logic        [NUM_PORTS-1:0]              port_live;
  logic        [NUM_PORTS-1:0]              rst_begin;
  logic        [NUM_PORTS-1:0]              marker_owed;
  logic        [NUM_PORTS-1:0]              port_open;  // live and its egress drain finished
  logic        [NUM_PORTS-1:0]              eg_closed;
  logic        [NUM_PORTS-1:0]              src_old;
  logic        [NUM_PORTS-1:0]              cut_owed;
  logic        [NUM_PORTS-1:0]              upsize_busy;
  logic        [NUM_PORTS-1:0]              ingress_busy;
  logic        [NUM_PORTS-1:0]              ingress_complete;
  logic        [NUM_PORTS-1:0]              rx_complete;  // received last word not yet stored
  logic        [NUM_PORTS-1:0]              raw_rx_valid;
  logic        [NUM_PORTS-1:0]              tx_mark;
  logic        [NUM_PORTS-1:0]              tx_mark_sent;

  // A port takes no receive beat, offers no credit value and shows no fc_init_ready before it
  // can advertise credits, which also keeps it closed after a port reset until its old entries
  // have left. The egress drain closes it in the cycle a reset condition appears.
  logic        [NUM_PORTS-1:0]              edge_open;
  logic        [NUM_PORTS-1:0]              edge_credited;

  assign edge_open[0]  = up_open;
  assign edge_credited = edge_open & fc_init_ready;

  // OPEN PORTS AT THE TAKE
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] rx_live;  // per port, with rx_beat
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] upsize_held;  // [source][egress], word 0 in a width converter

  // RECEIVE EDGE
  // Beats as the edge takes them, for the early failure check
  logic [NUM_PORTS-1:0] rx_take;
  logic [NUM_PORTS-1:0] rx_sop;
  logic [NUM_PORTS-1:0] rx_eop;
  logic [NUM_PORTS-1:0] rx_err;
  logic [NUM_PORTS-1:0][UP_DWC_W-1:0] rx_dw_count;
  tls_hdr_dw0_t [NUM_PORTS-1:0] rx_dw0;

  // UPSTREAM PORT EDGE
  assign rx_valid[0] = up_req_i.rx_valid && edge_credited[0];
  assign raw_rx_valid[0] = up_req_i.rx_valid;
  assign rx_beat[0] = '{
          sop: up_req_i.rx_sop,
          eop: up_req_i.rx_eop,
          dw_count: up_req_i.rx_dw_count,
          err: up_req_i.rx_err,
          data: up_req_i.rx_data
      };
  assign rx_take[0] = rx_valid[0] && rx_ready[0];
  assign rx_sop[0] = up_req_i.rx_sop;
  assign rx_eop[0] = up_req_i.rx_eop;
  assign rx_err[0] = up_req_i.rx_err;
  assign rx_dw_count[0] = up_req_i.rx_dw_count;
  assign rx_dw0[0] = tls_hdr_dw0_t'(up_req_i.rx_data[31:0]);
  assign upsize_busy[0] = 1'b0;
  assign rx_live[0] = port_open;
  assign upsize_held[0] = '0;
  assign tx_ready[0] = up_req_i.tx_ready && edge_open[0];
  assign tx_mark_sent[0] = 1'b0;  // port 0 holds back no request
  assign fc_in_valid[0] = up_req_i.fc_in_valid;
  assign fc_in_init[0] = up_req_i.fc_in_init;
  assign fc_in_type[0] = up_req_i.fc_in_type;
  assign fc_in_hdr[0] = up_req_i.fc_in_hdr;
  assign fc_in_data[0] = up_req_i.fc_in_data;
  assign fc_out_ready[0] = up_req_i.fc_out_ready && edge_credited[0];
  assign link_up[0] = up_req_i.link_up;
  assign link_state[0] = up_req_i.link_state;
  assign pm_accept[0] = up_req_i.pm_accept;
  assign pm_refuse[0] = up_req_i.pm_refuse;

  always_comb begin
    up_rsp_o = '0;
    up_rsp_o.rx_ready = rx_ready[0] && edge_credited[0];
    up_rsp_o.tx_valid = tx_valid[0] && edge_open[0];
    up_rsp_o.tx_sop = tx_beat[0].sop;
    up_rsp_o.tx_eop = tx_beat[0].eop;
    up_rsp_o.tx_dw_count = tx_beat[0].dw_count;
    up_rsp_o.tx_poison = tx_beat[0].err;
    up_rsp_o.tx_data = tx_beat[0].data;
    up_rsp_o.fc_out_valid = fc_out_valid[0] && edge_credited[0];
    up_rsp_o.fc_out_type = fc_out_type[0];
    up_rsp_o.fc_out_hdr = fc_out_hdr[0];
    up_rsp_o.fc_out_data = fc_out_data[0];
    up_rsp_o.fc_init_ready = edge_credited[0];
    up_rsp_o.pm_req = pm_req[0];
    up_rsp_o.pm_exit = pm_exit[0];
    up_rsp_o.hot_reset_out = 1'b0;
  end

  // DOWNSTREAM PORT EDGES
  for (genvar d = 0; d < CFG.num_dsp; d++) begin : g_dn_edge
    localparam int unsigned P = d + 1;
    logic dn_tx_valid;
    logic dn_tx_sop;
    logic dn_tx_eop;
    logic [DN_DWC_W-1:0] dn_tx_dw_count;
    logic dn_tx_poison;
    logic [DN_DATA_W-1:0] dn_tx_data;
    logic dn_rx_ready;

    assign edge_open[P] = up_open && port_open[P];

    assign raw_rx_valid[P] = dn_req_i[d].rx_valid;
    assign rx_take[P] = dn_req_i[d].rx_valid && edge_credited[P] && dn_rx_ready;
    assign rx_sop[P] = dn_req_i[d].rx_sop;
    assign rx_eop[P] = dn_req_i[d].rx_eop;
    assign rx_err[P] = dn_req_i[d].rx_err;
    assign rx_dw_count[P] = UP_DWC_W'(dn_req_i[d].rx_dw_count);
    assign rx_dw0[P] = tls_hdr_dw0_t'(dn_req_i[d].rx_data[31:0]);

    tls_xbar_upsize #(
        .NUM_PORTS(NUM_PORTS)
    ) u_upsize (
        .clk_i        (dp_clk[P]),
        .rst_ni       (core_rst_n),
        .port_rst_i   (port_rst[P]),
        .in_valid_i   (dn_req_i[d].rx_valid && edge_credited[P]),
        .in_ready_o   (dn_rx_ready),
        .in_sop_i     (dn_req_i[d].rx_sop),
        .in_eop_i     (dn_req_i[d].rx_eop),
        .in_dw_count_i(dn_req_i[d].rx_dw_count),
        .in_err_i     (dn_req_i[d].rx_err),
        .in_data_i    (dn_req_i[d].rx_data),
        .port_open_i  (port_open),
        .out_valid_o  (rx_valid[P]),
        .out_ready_i  (rx_ready[P]),
        .out_beat_o   (rx_beat[P]),
        .out_open_o   (rx_live[P]),
        .held_o       (upsize_held[P]),
        .busy_o       (upsize_busy[P])
    );

    tls_xbar_downsize u_downsize (
        .clk_i         (dp_clk[P]),
        .rst_ni        (core_rst_n),
        .port_rst_i    (port_rst[P]),
        .in_valid_i    (tx_valid[P]),
        .in_ready_o    (tx_ready[P]),
        .in_beat_i     (tx_beat[P]),
        .in_mark_i     (tx_mark[P]),
        .mark_sent_o   (tx_mark_sent[P]),
        .out_valid_o   (dn_tx_valid),
        .out_ready_i   (dn_req_i[d].tx_ready && edge_open[P]),
        .out_sop_o     (dn_tx_sop),
        .out_eop_o     (dn_tx_eop),
        .out_dw_count_o(dn_tx_dw_count),
        .out_poison_o  (dn_tx_poison),
        .out_data_o    (dn_tx_data)
    );

    assign fc_in_valid[P] = dn_req_i[d].fc_in_valid;
    assign fc_in_init[P] = dn_req_i[d].fc_in_init;
    assign fc_in_type[P] = dn_req_i[d].fc_in_type;
    assign fc_in_hdr[P] = dn_req_i[d].fc_in_hdr;
    assign fc_in_data[P] = dn_req_i[d].fc_in_data;
    assign fc_out_ready[P] = dn_req_i[d].fc_out_ready && edge_credited[P];
    assign link_up[P] = dn_req_i[d].link_up;
    assign link_state[P] = dn_req_i[d].link_state;
    assign pm_accept[P] = dn_req_i[d].pm_accept;
    assign pm_refuse[P] = dn_req_i[d].pm_refuse;

    always_comb begin
      dn_rsp_o[d] = '0;
      dn_rsp_o[d].rx_ready = dn_rx_ready && edge_credited[P];
      dn_rsp_o[d].tx_valid = dn_tx_valid && edge_open[P];
      dn_rsp_o[d].tx_sop = dn_tx_sop;
      dn_rsp_o[d].tx_eop = dn_tx_eop;
      dn_rsp_o[d].tx_dw_count = dn_tx_dw_count;
      dn_rsp_o[d].tx_poison = dn_tx_poison;
      dn_rsp_o[d].tx_data = dn_tx_data;
      dn_rsp_o[d].fc_out_valid = fc_out_valid[P] && edge_credited[P];
      dn_rsp_o[d].fc_out_type = fc_out_type[P];
      dn_rsp_o[d].fc_out_hdr = fc_out_hdr[P];
      dn_rsp_o[d].fc_out_data = fc_out_data[P];
      dn_rsp_o[d].fc_init_ready = edge_credited[P];
      dn_rsp_o[d].pm_req = pm_req[P];
      dn_rsp_o[d].pm_exit = pm_exit[P];
      dn_rsp_o[d].hot_reset_out = hot_reset_out[P] || up_req_i.hot_reset || dn_hot_reset_q;
    end
  end

  // CLOCK GATES
  // Gated clocks run while the core is in reset, so every datapath register also sees a clock
  // edge during reset and never starts from a state the asynchronous reset did not reach.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_clock_gate
    tls_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (dp_clk_en[p] || gate_force),
        .test_en_i(test_en_i),
        .gclk_o   (dp_clk[p])
    );
  end

  // CONFIGURATION
  tls_route_t [NUM_PORTS-1:0] route;
  tls_id_t [NUM_PORTS-1:0] bridge_id;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][3:0] arb_weight;
  tls_pm_policy_t [NUM_PORTS-1:0] pm_policy;
  logic [NUM_PORTS-1:0][1:0] aspm_ctl;
  logic cfg_req_valid;
  tls_cfg_req_t cfg_req;
  logic cfg_rsp_valid;
  tls_cfg_rsp_t cfg_rsp;
  logic [NUM_PORTS-1:0] ing_err_valid;
  tls_err_t [NUM_PORTS-1:0] ing_err;
  logic [NUM_PORTS-1:0] buf_err_valid;
  tls_err_t [NUM_PORTS-1:0] buf_err;
  logic [NUM_PORTS-1:0][2:0] err_report;
  logic [NUM_PORTS-1:0] cfg_rx_valid;
  tls_hdr_dw0_t [NUM_PORTS-1:0] cfg_rx_dw0;
  tls_req_dw1_t [NUM_PORTS-1:0] cfg_rx_dw1;
  logic [NUM_PORTS-1:0] msi_req;
  logic [NUM_PORTS-1:0] msi_cond_next;
  logic [NUM_PORTS-1:0][63:0] msi_addr;
  logic [NUM_PORTS-1:0][15:0] msi_data;

  tls_cfg #(
      .CFG(CFG)
  ) u_cfg (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .por_rst_ni     (por_rst_n),
      .sticky_hold_i  (sticky_hold),
      .cfg_req_valid_i(cfg_req_valid),
      .cfg_req_i      (cfg_req),
      .cfg_rsp_valid_o(cfg_rsp_valid),
      .cfg_rsp_o      (cfg_rsp),
      .route_o        (route),
      .bridge_id_o    (bridge_id),
      .arb_weight_o   (arb_weight),
      .pm_policy_o    (pm_policy),
      .aspm_ctl_o     (aspm_ctl),
      .link_up_i      (link_up),
      .link_state_i   (link_state),
      .rx_valid_i     (cfg_rx_valid),
      .rx_dw0_i       (cfg_rx_dw0),
      .rx_dw1_i       (cfg_rx_dw1),
      .ing_err_valid_i(ing_err_valid),
      .ing_err_i      (ing_err),
      .buf_err_valid_i(buf_err_valid),
      .buf_err_i      (buf_err),
      .err_report_o   (err_report),
      .msi_req_o      (msi_req),
      .msi_cond_next_o(msi_cond_next),
      .msi_addr_o     (msi_addr),
      .msi_data_o     (msi_data)
  );

  // INGRESS AND SOURCE BUFFERS
  logic [NUM_PORTS-1:0] ing_valid;
  logic [NUM_PORTS-1:0] ing_ready;
  tls_ing_word_t [NUM_PORTS-1:0] ing_word;
  tls_desc_t [NUM_PORTS-1:0] ing_desc;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] ing_routed;  // [source][egress]
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] src_routed;  // [source][egress], width converter included
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] ing_waiting;  // [source][egress], routed word 0 at its buffer
  logic [NUM_PORTS-1:0] routed_wake;
  /* verilator lint_off UNUSEDSIGNAL */  // only the upstream ingress issues configuration requests
  logic [NUM_PORTS-1:0] port_cfg_req_valid;
  tls_cfg_req_t [NUM_PORTS-1:0] port_cfg_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] link_valid;
  tls_link_t [NUM_PORTS-1:0] link;
  logic [NUM_PORTS-1:0] unlink_valid;
  tls_link_t [NUM_PORTS-1:0] unlink;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] unlink_done;  // by egress, then source
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] unlink_done_by_src;
  logic [NUM_PORTS-1:0] rd_valid;
  tls_rd_req_t [NUM_PORTS-1:0] rd_req;
  tls_word_t [NUM_PORTS-1:0] rd_data;
  logic [NUM_PORTS-1:0][1:0] bank_busy;
  logic [NUM_PORTS-1:0] wr_active;
  tls_entry_t [NUM_PORTS-1:0] wr_entry;
  tls_widx_t [NUM_PORTS-1:0] wr_words;
  tls_entry_map_t [NUM_PORTS-1:0] aborted;
  logic [NUM_PORTS-1:0] rel_valid;
  tls_release_t [NUM_PORTS-1:0] rel;
  tls_credit_avail_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] eg_avail;
  logic [NUM_PORTS-1:0] eg_consume_valid;
  tls_credit_use_t [NUM_PORTS-1:0] eg_consume;
  logic [NUM_PORTS-1:0] eg_refund_valid;
  tls_credit_use_t [NUM_PORTS-1:0] eg_refund;
  logic [NUM_PORTS-1:0] buf_holds;
  logic [NUM_PORTS-1:0] fc_pending;
  logic [NUM_PORTS-1:0] fail_ahead;
  logic [NUM_PORTS-1:0] fail_writing;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_PORTS-1:0] rel_to_port;
    tls_entry_t [NUM_PORTS-1:0] rel_entry;

    tls_ingress #(
        .CFG (CFG),
        .PORT(p)
    ) u_ingress (
        .clk_i          (dp_clk[p]),
        .rst_ni         (core_rst_n),
        .port_rst_i     (port_rst[p]),
        .in_valid_i     (rx_valid[p]),
        .in_ready_o     (rx_ready[p]),
        .in_beat_i      (rx_beat[p]),
        .route_i        (route),
        .in_live_i      (rx_live[p]),
        .out_valid_o    (ing_valid[p]),
        .out_ready_i    (ing_ready[p]),
        .out_word_o     (ing_word[p]),
        .out_desc_o     (ing_desc[p]),
        .routed_o       (ing_routed[p]),
        .cfg_req_valid_o(port_cfg_req_valid[p]),
        .cfg_req_o      (port_cfg_req[p]),
        .cfg_rsp_valid_i(cfg_rsp_valid && (p == 0)),
        .cfg_rsp_i      (cfg_rsp),
        .err_valid_o    (ing_err_valid[p]),
        .err_o          (ing_err[p]),
        .busy_o         (ingress_busy[p]),
        .complete_o     (ingress_complete[p])
    );

    assign rx_complete[p] = ingress_complete[p] || (rx_valid[p] && rx_beat[p].eop);

    // A reset of the source port clears its own width converter, so its own bit is not held.
    assign src_routed[p] = ing_routed[p] | (upsize_held[p] & ~(NUM_PORTS'(1) << p));
    assign ing_waiting[p] = (ing_valid[p] && ing_word[p].sop) ? ing_desc[p].egress_mask[NUM_PORTS-1:0] : '0;

    for (genvar e = 0; e < NUM_PORTS; e++) begin : g_rel
      assign rel_to_port[e] = rel_valid[e] && (rel[e].src == tls_port_t'(p));
      assign rel_entry[e] = rel[e].entry;
      assign unlink_done_by_src[p][e] = unlink_done[e][p];
    end

    tls_credit #(
        .CFG (CFG),
        .PORT(p)
    ) u_credit (
        .clk_i             (clk_i),
        .rst_ni            (core_rst_n),
        .port_rst_i        (port_rst[p]),
        .rst_begin_i       (rst_begin[p]),
        .marker_owed_o     (marker_owed[p]),
        .port_live_i       (port_open),
        .in_valid_i        (ing_valid[p]),
        .in_ready_o        (ing_ready[p]),
        .in_word_i         (ing_word[p]),
        .in_desc_i         (ing_desc[p]),
        .link_valid_o      (link_valid[p]),
        .link_o            (link[p]),
        .unlink_valid_o    (unlink_valid[p]),
        .unlink_o          (unlink[p]),
        .unlink_done_i     (unlink_done_by_src[p]),
        .rd_valid_i        (rd_valid[p]),
        .rd_req_i          (rd_req[p]),
        .rd_data_o         (rd_data[p]),
        .bank_busy_o       (bank_busy[p]),
        .wr_active_o       (wr_active[p]),
        .wr_entry_o        (wr_entry[p]),
        .wr_words_o        (wr_words[p]),
        .aborted_o         (aborted[p]),
        .rel_valid_i       (rel_to_port),
        .rel_entry_i       (rel_entry),
        .old_o             (src_old[p]),
        .cut_owed_i        (cut_owed[p]),
        .fc_out_valid_o    (fc_out_valid[p]),
        .fc_out_ready_i    (fc_out_ready[p]),
        .fc_out_type_o     (fc_out_type[p]),
        .fc_out_hdr_o      (fc_out_hdr[p]),
        .fc_out_data_o     (fc_out_data[p]),
        .fc_init_ready_o   (fc_init_ready[p]),
        .fc_in_valid_i     (fc_in_valid[p]),
        .fc_in_init_i      (fc_in_init[p]),
        .fc_in_type_i      (fc_in_type[p]),
        .fc_in_hdr_i       (fc_in_hdr[p]),
        .fc_in_data_i      (fc_in_data[p]),
        .eg_avail_o        (eg_avail[p]),
        .eg_consume_valid_i(eg_consume_valid[p]),
        .eg_consume_i      (eg_consume[p]),
        .eg_refund_valid_i (eg_refund_valid[p]),
        .eg_refund_i       (eg_refund[p]),
        .err_valid_o       (buf_err_valid[p]),
        .err_o             (buf_err[p]),
        .holds_o           (buf_holds[p]),
        .fc_pending_o      (fc_pending[p])
    );

    tls_xbar_early_fail u_early_fail (
        .clk_i        (clk_i),
        .rst_ni       (core_rst_n),
        .port_rst_i   (port_rst[p]),
        .rx_take_i    (rx_take[p]),
        .rx_sop_i     (rx_sop[p]),
        .rx_eop_i     (rx_eop[p]),
        .rx_err_i     (rx_err[p]),
        .rx_dw_count_i(rx_dw_count[p]),
        .rx_dw0_i     (rx_dw0[p]),
        .buf_take_i   (ing_valid[p] && ing_ready[p]),
        .buf_sop_i    (ing_word[p].sop),
        .buf_eop_i    (ing_word[p].eop),
        .buf_fail_i   (ing_word[p].fail),
        .ahead_o      (fail_ahead[p]),
        .writing_o    (fail_writing[p])
    );
  end

  // One-word TLPs that the buffer takes without an error, for the bridges' received messages
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cfg_rx
    assign cfg_rx_valid[p] = ing_valid[p] && ing_ready[p] && ing_word[p].sop && ing_word[p].eop &&
        !ing_word[p].fail && (ing_desc[p].err == ERR_NONE);
    assign cfg_rx_dw0[p] = tls_hdr_dw0_t'(ing_word[p].data[31:0]);
    assign cfg_rx_dw1[p] = tls_req_dw1_t'(ing_word[p].data[63:32]);
  end

  assign cfg_req_valid = port_cfg_req_valid[0];
  assign cfg_req = port_cfg_req[0];

  // ORDERING QUEUES
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] head_valid;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] head_eligible;
  tls_entry_t [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] head_entry;
  tls_qinfo_t [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] head_info;
  logic [NUM_PORTS-1:0] pop_valid;
  tls_port_t [NUM_PORTS-1:0] pop_src;
  tls_class_e [NUM_PORTS-1:0] pop_cls;
  logic [NUM_PORTS-1:0] queued;
  logic [NUM_PORTS-1:0] occupied;
  logic [NUM_PORTS-1:0] relink_valid;
  tls_entry_t [NUM_PORTS-1:0] relink_entry;
  tls_qinfo_t [NUM_PORTS-1:0] relink_info;
  logic [NUM_PORTS-1:0] relink_ready;

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_order
    tls_order #(
        .CFG (CFG),
        .PORT(e)
    ) u_order (
        .clk_i          (clk_i),
        .rst_ni         (core_rst_n),
        .link_valid_i   (link_valid),
        .link_i         (link),
        .unlink_valid_i (unlink_valid),
        .unlink_i       (unlink),
        .unlink_done_o  (unlink_done[e]),
        .relink_valid_i (relink_valid[e]),
        .relink_entry_i (relink_entry[e]),
        .relink_info_i  (relink_info[e]),
        .relink_ready_o (relink_ready[e]),
        .head_valid_o   (head_valid[e]),
        .head_eligible_o(head_eligible[e]),
        .head_entry_o   (head_entry[e]),
        .head_info_o    (head_info[e]),
        .pop_valid_i    (pop_valid[e]),
        .pop_src_i      (pop_src[e]),
        .pop_cls_i      (pop_cls[e]),
        .queued_o       (queued[e]),
        .occupied_o     (occupied[e])
    );
  end

  // CROSSBAR
  logic [NUM_PORTS-1:0] eg_hold;
  logic [NUM_PORTS-1:0] eg_wake;
  logic [NUM_PORTS-1:0] eg_busy;
  tls_word_t [NUM_PORTS-1:0] cpl_req_word;
  logic [NUM_PORTS-1:0][2:0] cpl_status;
  tls_word_t [NUM_PORTS-1:0] cpl_word;
  logic msg_valid;
  logic msg_ready;
  logic msg_chosen;
  tls_word_t msg_word;
  tls_qinfo_t msg_info;
  logic consume_valid;
  tls_consume_t consume;

  tls_xbar #(
      .CFG(CFG)
  ) u_xbar (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .eg_clk_i          (dp_clk),
      .port_rst_i        (port_rst),
      .head_valid_i      (head_valid),
      .head_eligible_i   (head_eligible),
      .head_entry_i      (head_entry),
      .head_info_i       (head_info),
      .pop_valid_o       (pop_valid),
      .pop_src_o         (pop_src),
      .pop_cls_o         (pop_cls),
      .rd_valid_o        (rd_valid),
      .rd_req_o          (rd_req),
      .rd_data_i         (rd_data),
      .bank_busy_i       (bank_busy),
      .wr_active_i       (wr_active),
      .wr_entry_i        (wr_entry),
      .wr_words_i        (wr_words),
      .aborted_i         (aborted),
      .fail_ahead_i      (fail_ahead),
      .fail_writing_i    (fail_writing),
      .rel_valid_o       (rel_valid),
      .rel_o             (rel),
      .relink_valid_o    (relink_valid),
      .relink_entry_o    (relink_entry),
      .relink_info_o     (relink_info),
      .relink_ready_i    (relink_ready),
      .src_old_i         (src_old),
      .eg_avail_i        (eg_avail),
      .eg_consume_valid_o(eg_consume_valid),
      .eg_consume_o      (eg_consume),
      .eg_refund_valid_o (eg_refund_valid),
      .eg_refund_o       (eg_refund),
      .arb_weight_i      (arb_weight),
      .eg_hold_i         (eg_hold),
      .eg_drain_i        (~port_live),
      .occupied_i        (occupied),
      .routed_i          (src_routed),
      .eg_closed_o       (eg_closed),
      .cut_owed_o        (cut_owed),
      .eg_wake_o         (eg_wake),
      .cpl_req_word_o    (cpl_req_word),
      .cpl_status_o      (cpl_status),
      .cpl_word_i        (cpl_word),
      .msg_valid_i       (msg_valid),
      .msg_word_i        (msg_word),
      .msg_info_i        (msg_info),
      .msg_ready_o       (msg_ready),
      .msg_chosen_o      (msg_chosen),
      .consume_valid_o   (consume_valid),
      .consume_o         (consume),
      .tx_valid_o        (tx_valid),
      .tx_ready_i        (tx_ready),
      .tx_beat_o         (tx_beat),
      .tx_mark_o         (tx_mark),
      .tx_mark_sent_i    (tx_mark_sent),
      .eg_busy_o         (eg_busy)
  );

  assign port_open = ~eg_closed;

  // INTERNAL SOURCE
  logic pme_to_ack_req;

  tls_msg #(
      .CFG(CFG)
  ) u_msg (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .bridge_id_i     (bridge_id),
      .route_i         (route),
      .cpl_req_word_i  (cpl_req_word),
      .cpl_status_i    (cpl_status),
      .cpl_word_o      (cpl_word),
      .msg_valid_o     (msg_valid),
      .msg_word_o      (msg_word),
      .msg_info_o      (msg_info),
      .msg_ready_i     (msg_ready),
      .msg_chosen_i    (msg_chosen),
      .consume_valid_i (consume_valid),
      .consume_i       (consume),
      .err_report_i    (err_report),
      .pme_to_ack_req_i(pme_to_ack_req),
      .msi_req_i       (msi_req),
      .msi_cond_next_i (msi_cond_next),
      .msi_addr_i      (msi_addr),
      .msi_data_i      (msi_data)
  );

  // POWER MANAGEMENT
  logic [NUM_PORTS-1:0] sec_bus_reset;
  logic [NUM_PORTS-1:0] d3hot;
  logic turn_off_valid;
  logic [NUM_PORTS-1:1] turn_off_mask;
  logic [NUM_PORTS-1:1] marker_link;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sbr
    assign sec_bus_reset[p] = route[p].sec_bus_reset;
    assign d3hot[p] = route[p].d3hot;
  end

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_marker_link
    assign marker_link[p] = link_valid[p] && link[p].info.marker;
  end

  assign turn_off_valid = link_valid[0] && link[0].info.turn_off;

  // A TLP counts as work for its egresses from its routing, also while it waits at its buffer
  // for an entry, so the exit bound runs from there.
  always_comb begin
    routed_wake = '0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      routed_wake = routed_wake | ing_waiting[s];
    end
  end

  // A copy linked to a port whose egress still drains a reset is dropped unsent, so that port
  // owes nothing for it. Routing may have seen the port open long before the link.
  assign turn_off_mask = link[0].egress_mask[NUM_PORTS-1:1] & port_open[NUM_PORTS-1:1];

  tls_pm #(
      .CFG(CFG)
  ) u_pm (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .link_up_i       (link_up),
      .link_state_i    (link_state),
      .pm_accept_i     (pm_accept),
      .pm_refuse_i     (pm_refuse),
      .pm_req_o        (pm_req),
      .pm_exit_o       (pm_exit),
      .hot_reset_out_o (hot_reset_out),
      .pm_policy_i     (pm_policy),
      .aspm_ctl_i      (aspm_ctl),
      .d3hot_i         (d3hot),
      .sec_bus_reset_i (sec_bus_reset),
      .rx_valid_i      (raw_rx_valid),
      .upsize_busy_i   (upsize_busy),
      .ingress_busy_i  (ingress_busy),
      .rx_complete_i   (rx_complete),
      .buf_holds_i     (buf_holds),
      .fc_pending_i    (fc_pending),
      .queued_i        (queued | routed_wake),
      .eg_busy_i       (eg_busy),
      .eg_wake_i       (eg_wake),
      .turn_off_valid_i(turn_off_valid),
      .turn_off_mask_i (turn_off_mask),
      .marker_link_i   (marker_link),
      .marker_owed_i   (marker_owed),
      .consume_valid_i (consume_valid),
      .consume_i       (consume),
      .pme_to_ack_req_o(pme_to_ack_req),
      .eg_hold_o       (eg_hold),
      .port_rst_o      (port_rst),
      .rst_begin_o     (rst_begin),
      .port_live_o     (port_live),
      .dp_clk_en_o     (dp_clk_en)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_upstream_never_port_reset :
  assert property (@(posedge clk_i) disable iff (!core_rst_n) !port_rst[0]);

  a_gates_open_in_core_reset :
  assert property (@(posedge clk_i) disable iff (!por_rst_n) !core_rst_n |-> gate_force)
  else $error("tls_switch: a clock gate may close while the core is in reset");

  a_core_reset_from_flop :
  assert property (@(posedge clk_i) disable iff (!por_rst_n) link_reset |=> !core_rst_n)
  else $error("tls_switch: a whole-switch reset condition did not reset the core");

  a_closed_on_condition :
  assert property (@(posedge clk_i) disable iff (!por_rst_n)
      link_reset |-> !up_rsp_o.rx_ready && !up_rsp_o.tx_valid && !up_rsp_o.fc_out_valid &&
      !up_rsp_o.fc_init_ready)
  else $error("tls_switch: port 0 open in the cycle a whole-switch reset condition appeared");

  for (genvar d = 0; d < CFG.num_dsp; d++) begin : g_assert_dn
    a_dn_closed_on_condition :
    assert property (@(posedge clk_i) disable iff (!por_rst_n)
        link_reset |-> !dn_rsp_o[d].rx_ready && !dn_rsp_o[d].tx_valid &&
        !dn_rsp_o[d].fc_out_valid && !dn_rsp_o[d].fc_init_ready)
    else $error("tls_switch: port %0d open during a whole-switch reset condition", d + 1);

    a_link_down_hot_reset :
    assert property (@(posedge clk_i) disable iff (!por_rst_n)
        up_down |=> dn_rsp_o[d].hot_reset_out)
    else $error("tls_switch: no hot reset sent on port %0d after an upstream reset", d + 1);
  end

  a_link_down_hot_reset_length :
  assert property (@(posedge clk_i) disable iff (!por_rst_n) $fell(
      up_down
  ) && $past(
      por_rst_n
  ) |-> dn_hot_reset_q [* SYNC_STAGES + 1])
  else $error("tls_switch: downstream hot reset ended early after an upstream DL_Down");

  a_closed_in_core_reset :
  assert property (@(posedge clk_i) disable iff (!por_rst_n)
      !core_rst_n |-> !up_rsp_o.rx_ready && !up_rsp_o.tx_valid && !up_rsp_o.fc_out_valid);

  // The beat is abandoned when the port closes for a whole-switch reset condition, one cycle
  // before core_rst_n falls.
  a_tx_stable_until_ready :
  assert property (@(posedge clk_i) disable iff (!core_rst_n)
      up_rsp_o.tx_valid && !up_req_i.tx_ready |=> !edge_open[0] || (up_rsp_o.tx_valid && $stable(
      up_rsp_o.tx_data
  )));
`endif

endmodule
